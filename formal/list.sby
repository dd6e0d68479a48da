[tasks]
prove_order
prove_rank
prove_rise
prove_step
prove_ends
prove_found0
prove_found1
prove_found2
prove_found3
prove_found4
prove_found5
prove_found6
prove_found7
prove_state
prove_onto yices
prove_select
prove
cover

[options]
prove_order: mode prove
prove_order: depth 4
prove_rank: mode prove
prove_rank: depth 4
prove_rise: mode prove
prove_rise: depth 2
prove_step: mode prove
prove_step: depth 2
prove_ends: mode prove
prove_ends: depth 2
prove_found0: mode prove
prove_found0: depth 2
prove_found1: mode prove
prove_found1: depth 2
prove_found2: mode prove
prove_found2: depth 2
prove_found3: mode prove
prove_found3: depth 2
prove_found4: mode prove
prove_found4: depth 2
prove_found5: mode prove
prove_found5: depth 2
prove_found6: mode prove
prove_found6: depth 2
prove_found7: mode prove
prove_found7: depth 2
prove_state: mode prove
prove_state: depth 2
prove_onto: mode prove
prove_onto: depth 1
prove_select: mode prove
prove_select: depth 3
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16
timeout 1500
vcd off

[engines]
# Bitwuzla had not closed step 7 after nine minutes once the check input was added, Yices closes it in about a minute
~yices: smtbmc bitwuzla
yices: smtbmc yices

[script]
# the design's own assertions use implications, which this reader does not take
prove_order: read_slang -DSYNTHESIS --unroll-limit=100000 -G ProofStep=0 --top ff_list_formal ff_pkg.sv ff_list.sv ff_list_props.sv ff_list_formal.sv
prove_rank: read_slang -DSYNTHESIS --unroll-limit=100000 -G ProofStep=1 --top ff_list_formal ff_pkg.sv ff_list.sv ff_list_props.sv ff_list_formal.sv
prove_rise: read_slang -DSYNTHESIS --unroll-limit=100000 -G ProofStep=2 --top ff_list_formal ff_pkg.sv ff_list.sv ff_list_props.sv ff_list_formal.sv
prove_step: read_slang -DSYNTHESIS --unroll-limit=100000 -G ProofStep=3 --top ff_list_formal ff_pkg.sv ff_list.sv ff_list_props.sv ff_list_formal.sv
prove_ends: read_slang -DSYNTHESIS --unroll-limit=100000 -G ProofStep=4 --top ff_list_formal ff_pkg.sv ff_list.sv ff_list_props.sv ff_list_formal.sv
prove_found0: read_slang -DSYNTHESIS --unroll-limit=100000 -G ProofStep=5 -G FoundRank=0 --top ff_list_formal ff_pkg.sv ff_list.sv ff_list_props.sv ff_list_formal.sv
prove_found1: read_slang -DSYNTHESIS --unroll-limit=100000 -G ProofStep=5 -G FoundRank=1 --top ff_list_formal ff_pkg.sv ff_list.sv ff_list_props.sv ff_list_formal.sv
prove_found2: read_slang -DSYNTHESIS --unroll-limit=100000 -G ProofStep=5 -G FoundRank=2 --top ff_list_formal ff_pkg.sv ff_list.sv ff_list_props.sv ff_list_formal.sv
prove_found3: read_slang -DSYNTHESIS --unroll-limit=100000 -G ProofStep=5 -G FoundRank=3 --top ff_list_formal ff_pkg.sv ff_list.sv ff_list_props.sv ff_list_formal.sv
prove_found4: read_slang -DSYNTHESIS --unroll-limit=100000 -G ProofStep=5 -G FoundRank=4 --top ff_list_formal ff_pkg.sv ff_list.sv ff_list_props.sv ff_list_formal.sv
prove_found5: read_slang -DSYNTHESIS --unroll-limit=100000 -G ProofStep=5 -G FoundRank=5 --top ff_list_formal ff_pkg.sv ff_list.sv ff_list_props.sv ff_list_formal.sv
prove_found6: read_slang -DSYNTHESIS --unroll-limit=100000 -G ProofStep=5 -G FoundRank=6 --top ff_list_formal ff_pkg.sv ff_list.sv ff_list_props.sv ff_list_formal.sv
prove_found7: read_slang -DSYNTHESIS --unroll-limit=100000 -G ProofStep=5 -G FoundRank=7 --top ff_list_formal ff_pkg.sv ff_list.sv ff_list_props.sv ff_list_formal.sv
prove_state: read_slang -DSYNTHESIS --unroll-limit=100000 -G ProofStep=6 --top ff_list_formal ff_pkg.sv ff_list.sv ff_list_props.sv ff_list_formal.sv
prove_onto: read_slang -DSYNTHESIS --unroll-limit=100000 -G ProofStep=7 --top ff_list_formal ff_pkg.sv ff_list.sv ff_list_props.sv ff_list_formal.sv
prove_select: read_slang -DSYNTHESIS --unroll-limit=100000 -G ProofStep=8 --top ff_list_formal ff_pkg.sv ff_list.sv ff_list_props.sv ff_list_formal.sv
prove: read_slang -DSYNTHESIS --unroll-limit=100000 -G ProofStep=9 --top ff_list_formal ff_pkg.sv ff_list.sv ff_list_props.sv ff_list_formal.sv
cover: read_slang -DSYNTHESIS --unroll-limit=100000 -G ProofStep=9 --top ff_list_formal ff_pkg.sv ff_list.sv ff_list_props.sv ff_list_formal.sv
# a step before the last checks its own claims alone
prove_order: chformal -assert -remove ff_list_formal/u_props.a_*
prove_rank: chformal -assert -remove ff_list_formal/u_props.a_*
prove_rise: chformal -assert -remove ff_list_formal/u_props.a_*
prove_step: chformal -assert -remove ff_list_formal/u_props.a_*
prove_ends: chformal -assert -remove ff_list_formal/u_props.a_*
prove_found0: chformal -assert -remove ff_list_formal/u_props.a_*
prove_found1: chformal -assert -remove ff_list_formal/u_props.a_*
prove_found2: chformal -assert -remove ff_list_formal/u_props.a_*
prove_found3: chformal -assert -remove ff_list_formal/u_props.a_*
prove_found4: chformal -assert -remove ff_list_formal/u_props.a_*
prove_found5: chformal -assert -remove ff_list_formal/u_props.a_*
prove_found6: chformal -assert -remove ff_list_formal/u_props.a_*
prove_found7: chformal -assert -remove ff_list_formal/u_props.a_*
prove_state: chformal -assert -remove ff_list_formal/u_props.a_*
prove_onto: chformal -assert -remove ff_list_formal/u_props.a_*
prove_select: chformal -assert -remove ff_list_formal/u_props.a_*
prep -top ff_list_formal
async2sync

[files]
rtl/ff_pkg.sv
rtl/ff_list.sv
formal/ff_list_props.sv
formal/ff_list_formal.sv
