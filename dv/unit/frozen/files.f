rtl/ff_pkg.sv
rtl/ff_tables_pkg.sv
rtl/ff_frozen_pkg.sv
rtl/ff_frozen_scan.sv
rtl/ff_frozen_roles.sv
rtl/ff_frozen_mask.sv
rtl/ff_frozen_len.sv
rtl/ff_frozen.sv
dv/model/ff_model_pkg.sv
dv/unit/frozen/tb_frozen.sv
