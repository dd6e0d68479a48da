[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24
timeout 150
vcd off

[engines]
smtbmc bitwuzla

[script]
# the design's own assertions use implications, which this reader does not take
read_slang -DSYNTHESIS --top ff_ring_wr_formal ff_pkg.sv ff_ring_wr.sv ff_ring_wr_props.sv ff_ring_wr_formal.sv
prep -top ff_ring_wr_formal
async2sync

[files]
rtl/ff_pkg.sv
rtl/ff_ring_wr.sv
formal/ff_ring_wr_props.sv
formal/ff_ring_wr_formal.sv
