rtl/ff_pkg.sv
dv/models/fakeram7_256x32.sv
rtl/ff_ram_256x32.sv
rtl/ff_dup.sv
rtl/ff_rec_fifo.sv
rtl/ff_ring_wr.sv
rtl/ff_dci_out.sv
+incdir+dv/unit/common
dv/unit/dci_out/tb_dci_out.sv
formal/ff_dup_props.sv
