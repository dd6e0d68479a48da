-f dv/unit/dci_out/files.f
dv/unit/dci_out/tb_dci_out_ring.sv
formal/ff_ring_wr_props.sv
