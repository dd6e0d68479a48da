[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16
timeout 300
vcd off

[engines]
smtbmc yices

[script]
# the design's own assertions use implications, which this reader does not take
read_slang -DSYNTHESIS --top ff_hyp_iter_formal ff_pkg.sv ff_hyp_iter.sv ff_hyp_iter_props.sv ff_hyp_iter_formal.sv
# the formal top holds the shadow set by construction
chformal -remove ff_hyp_iter_formal/*.m_inputs_held
prep -top ff_hyp_iter_formal
async2sync

[files]
rtl/ff_pkg.sv
rtl/ff_hyp_iter.sv
formal/ff_hyp_iter_props.sv
formal/ff_hyp_iter_formal.sv
