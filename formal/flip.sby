[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
timeout 150
vcd off

[engines]
smtbmc yices

[script]
# the design's own assertions use implications, which this reader does not take
read_slang -DSYNTHESIS --top ff_flip_formal ff_pkg.sv ff_flip.sv ff_flip_props.sv ff_flip_formal.sv
prep -top ff_flip_formal
async2sync

[files]
rtl/ff_pkg.sv
rtl/ff_flip.sv
formal/ff_flip_props.sv
formal/ff_flip_formal.sv
