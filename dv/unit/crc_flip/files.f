rtl/ff_pkg.sv
rtl/ff_tables_pkg.sv
rtl/ff_crc.sv
rtl/ff_flip.sv
dv/unit/crc_flip/tb_crc_flip.sv
formal/ff_flip_props.sv
