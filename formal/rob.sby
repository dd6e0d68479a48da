[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
timeout 150
vcd off

[engines]
smtbmc bitwuzla

[script]
# the design's own assertions use implications, which this reader does not take
read_slang -DSYNTHESIS --top ff_rob_formal ff_pkg.sv ff_rob.sv ff_rob_props.sv ff_rob_formal.sv
prep -top ff_rob_formal
async2sync

[files]
rtl/ff_pkg.sv
rtl/ff_rob.sv
formal/ff_rob_props.sv
formal/ff_rob_formal.sv
