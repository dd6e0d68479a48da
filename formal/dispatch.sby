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
smtbmc bitwuzla

[script]
# the design's own assertions use implications, which this reader does not take
read_slang -DSYNTHESIS --top ff_dispatch_formal ff_pkg.sv ff_dispatch.sv ff_dispatch_props.sv ff_dispatch_formal.sv
prep -top ff_dispatch_formal
async2sync

[files]
rtl/ff_pkg.sv
rtl/ff_dispatch.sv
formal/ff_dispatch_props.sv
formal/ff_dispatch_formal.sv
