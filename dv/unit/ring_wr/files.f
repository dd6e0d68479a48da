rtl/ff_pkg.sv
rtl/ff_ring_wr.sv
+incdir+dv/unit/common
dv/unit/ring_wr/tb_ring_wr.sv
formal/ff_ring_wr_props.sv
