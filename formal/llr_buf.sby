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
read_slang -DSYNTHESIS --top ff_llr_buf_formal ff_pkg.sv fakeram7_2048x39_cut.sv ff_ram_2048x39.sv ff_llr_buf.sv ff_llr_buf_props.sv ff_llr_buf_formal.sv
# the macros' read data is free, since ownership does not depend on it
cutpoint -blackbox
prep -top ff_llr_buf_formal
async2sync

[files]
rtl/ff_pkg.sv
rtl/ff_ram_2048x39.sv
rtl/ff_llr_buf.sv
formal/fakeram7_2048x39_cut.sv
formal/ff_llr_buf_props.sv
formal/ff_llr_buf_formal.sv
