[tasks]
prove
cover yices
prove_ue one_core

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
prove_ue: mode prove
prove_ue: depth 4
timeout 600
vcd off

[engines]
# the cover task reaches its points sooner on Yices
~yices: smtbmc bitwuzla
yices: smtbmc yices

[script]
# the design's own assertions use implications, which this reader does not take
~one_core: read_slang -DSYNTHESIS --top ff_hyp_sched_formal ff_pkg.sv ff_hyp_iter_cut.sv ff_rob.sv ff_dispatch.sv ff_hyp_sched.sv ff_rob_props.sv ff_dispatch_props.sv ff_hyp_sched_props.sv ff_deadline_props.sv ff_tb_bind.sv ff_hyp_sched_formal.sv
one_core: read_slang -DSYNTHESIS -G Cores=1 --top ff_hyp_sched_formal ff_pkg.sv ff_hyp_iter_cut.sv ff_rob.sv ff_dispatch.sv ff_hyp_sched.sv ff_rob_props.sv ff_dispatch_props.sv ff_hyp_sched_props.sv ff_deadline_props.sv ff_tb_bind.sv ff_hyp_sched_formal.sv
# the iterator's outputs and the prep length are free, within the rules of ff_hyp_sched_props
cutpoint -blackbox
cutpoint ff_hyp_sched_formal/u_dut.prep_left_q
# what the dispatch units and the reorder buffer assume of the scheduler is proved here
chformal -assume -assume2assert ff_hyp_sched_formal/*.m_fill_fresh ff_hyp_sched_formal/*.m_prep_done ff_hyp_sched_formal/*.m_alloc_room ff_hyp_sched_formal/*.m_names ff_hyp_sched_formal/*.m_result_late
prep -top ff_hyp_sched_formal
async2sync

[files]
rtl/ff_pkg.sv
rtl/ff_rob.sv
rtl/ff_dispatch.sv
rtl/ff_hyp_sched.sv
formal/ff_hyp_iter_cut.sv
formal/ff_rob_props.sv
formal/ff_dispatch_props.sv
formal/ff_hyp_sched_props.sv
formal/ff_deadline_props.sv
dv/tb/ff_tb_bind.sv
formal/ff_hyp_sched_formal.sv
