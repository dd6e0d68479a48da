+define+FF_TB_GATE
rtl/ff_pkg.sv
rtl/ff_tables_pkg.sv
-f dv/tb/ff_tb.f
