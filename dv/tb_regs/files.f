-f rtl/ff_scf_ue.f
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x32.sv
+incdir+dv/tb_regs
dv/tb_regs/tb_regs.sv
