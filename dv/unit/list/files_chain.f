rtl/ff_pkg.sv
rtl/ff_tables_pkg.sv
rtl/ff_core_pkg.sv
rtl/ff_list.sv
formal/ff_list_props.sv
rtl/ff_crc.sv
rtl/ff_psum.sv
dv/unit/list/list_ref_pkg.sv
dv/unit/list/tb_list_chain.sv
