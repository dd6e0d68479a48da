rtl/ff_pkg.sv
rtl/ff_dup.sv
dv/unit/dup/tb_dup.sv
formal/ff_dup_props.sv
