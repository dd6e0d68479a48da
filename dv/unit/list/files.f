rtl/ff_pkg.sv
rtl/ff_list.sv
dv/unit/list/tb_list.sv
