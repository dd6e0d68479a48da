dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x32.sv
dv/model/ff_model_pkg.sv
+incdir+dv/tb
dv/tb/ff_tb_pkg.sv
dv/tb/ff_tb_apb_master.sv
dv/tb/ff_tb_axis_source.sv
dv/tb/ff_tb_frame_timer.sv
dv/tb/ff_tb_monitor.sv
dv/tb/ff_tb_scoreboard.sv
dv/tb/ff_tb_cover.sv
dv/tb/ff_scf_ue_tb.sv
formal/ff_deadline_props.sv
formal/ff_list_props.sv
dv/tb/ff_tb_full_check.sv
dv/tb/ff_tb_bind.sv
dv/tb/ff_tb_bind_list.sv
