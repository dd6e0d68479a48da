rtl/ff_pkg.sv
dv/models/fakeram7_2048x39.sv
rtl/ff_ram_2048x39.sv
rtl/ff_llr_buf.sv
dv/unit/llr_buf/tb_llr_buf.sv
formal/ff_llr_buf_props.sv
