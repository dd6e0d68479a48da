rtl/ff_pkg.sv
rtl/ff_hyp_iter.sv
rtl/ff_rob.sv
rtl/ff_dispatch.sv
rtl/ff_hyp_sched.sv
dv/unit/hyp_sched/tb_hyp_sched.sv
dv/unit/hyp_sched/tb_hyp_sched_ue2.sv
formal/ff_rob_props.sv
formal/ff_dispatch_props.sv
formal/ff_hyp_sched_props.sv
formal/ff_deadline_props.sv
dv/tb/ff_tb_bind.sv
formal/ff_hyp_iter_props.sv
