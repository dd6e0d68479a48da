rtl/ff_pkg.sv
rtl/ff_list.sv
formal/ff_list_props.sv
dv/unit/list/list_ref_pkg.sv
dv/unit/list/tb_list.sv
