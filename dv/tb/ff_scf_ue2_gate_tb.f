+define+FF_TB_UE2
+define+FF_TB_GATE
rtl/ff_pkg.sv
rtl/ff_tables_pkg.sv
-f dv/tb/ff_tb.f
dv/tb/ff_tb_axi_mem.sv
