rtl/ff_pkg.sv
rtl/ff_tables_pkg.sv
dv/model/ff_model_pkg.sv
dv/py/tb_model_py.sv
