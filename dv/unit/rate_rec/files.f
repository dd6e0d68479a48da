rtl/ff_pkg.sv
rtl/ff_tables_pkg.sv
rtl/ff_rate_rec.sv
dv/model/ff_model_pkg.sv
dv/unit/rate_rec/tb_rate_rec.sv
