rtl/ff_pkg.sv
rtl/ff_dup.sv
dv/unit/dup/tb_dup.sv
