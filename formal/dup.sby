[tasks]
prove
prove_small small
cover_small small

[options]
prove: mode prove
prove: depth 4
prove_small: mode prove
prove_small: depth 4
cover_small: mode cover
cover_small: depth 16
timeout 150
vcd off

[engines]
smtbmc bitwuzla

[script]
# the design's own assertions use implications, which this reader does not take
~small: read_slang -DSYNTHESIS --top ff_dup_formal ff_pkg.sv ff_dup.sv ff_dup_props.sv ff_dup_formal.sv
small: read_slang -DSYNTHESIS -G Entries=2 --top ff_dup_formal ff_pkg.sv ff_dup.sv ff_dup_props.sv ff_dup_formal.sv
prep -top ff_dup_formal
async2sync

[files]
rtl/ff_pkg.sv
rtl/ff_dup.sv
formal/ff_dup_props.sv
formal/ff_dup_formal.sv
