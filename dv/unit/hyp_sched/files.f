rtl/ff_pkg.sv
rtl/ff_tables_pkg.sv
rtl/ff_hyp_iter.sv
rtl/ff_rob.sv
rtl/ff_hyp_sched.sv
dv/model/ff_model_pkg.sv
dv/unit/hyp_sched/tb_hyp_sched.sv
