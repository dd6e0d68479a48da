[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
timeout 600
vcd off

[engines]
smtbmc bitwuzla

[script]
# the design's own assertions use implications, which this reader does not take
# the datapath unrolls its channel and slice reads far past the reader's default loop limit
read_slang -DSYNTHESIS --unroll-limit=200000 --top ff_list_ptr_formal ff_pkg.sv ff_tables_pkg.sv ff_core_pkg.sv ff_sc_pe_cut.sv ff_sc_root.sv ff_sc_dp.sv ff_list_ptr_props.sv ff_list_ptr_formal.sv
# every element output is free, so each slice write stores a value of the solver's choosing
cutpoint -blackbox
prep -top ff_list_ptr_formal
flatten
opt_clean
async2sync

[files]
rtl/ff_pkg.sv
rtl/ff_tables_pkg.sv
rtl/ff_core_pkg.sv
formal/ff_sc_pe_cut.sv
rtl/ff_sc_root.sv
rtl/ff_sc_dp.sv
formal/ff_list_ptr_props.sv
formal/ff_list_ptr_formal.sv
