rtl/ff_pkg.sv
rtl/ff_ring_wr.sv
dv/unit/ring_wr/tb_ring_wr.sv
