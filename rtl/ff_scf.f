rtl/ff_pkg.sv
rtl/ff_tables_pkg.sv
rtl/ff_core_pkg.sv
rtl/ff_frozen_pkg.sv
rtl/ff_ram_2048x39.sv
rtl/ff_ram_256x32.sv
rtl/ff_csr.sv
rtl/ff_llr_buf.sv
rtl/ff_hyp_iter.sv
rtl/ff_rob.sv
rtl/ff_dispatch.sv
rtl/ff_hyp_sched.sv
rtl/ff_rate_rec.sv
rtl/ff_frozen_mask.sv
rtl/ff_frozen_scan.sv
rtl/ff_frozen_roles.sv
rtl/ff_frozen_len.sv
rtl/ff_frozen.sv
rtl/ff_crc.sv
rtl/ff_flip.sv
rtl/ff_psum.sv
rtl/ff_chan_set.sv
rtl/ff_sc_pe.sv
rtl/ff_sc_root.sv
rtl/ff_sc_dp.sv
rtl/ff_sc_ctrl.sv
rtl/ff_list.sv
rtl/ff_list_ctrl.sv
rtl/ff_scl.sv
rtl/ff_sc_core.sv
rtl/ff_dup.sv
rtl/ff_rec_fifo.sv
rtl/ff_ring_wr.sv
rtl/ff_dci_out.sv
rtl/ff_scf.sv
