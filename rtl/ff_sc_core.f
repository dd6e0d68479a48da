rtl/ff_pkg.sv
rtl/ff_tables_pkg.sv
rtl/ff_core_pkg.sv
rtl/ff_sc_pe.sv
rtl/ff_psum.sv
rtl/ff_chan_set.sv
rtl/ff_sc_ctrl.sv
rtl/ff_sc_root.sv
rtl/ff_sc_dp.sv
rtl/ff_crc.sv
rtl/ff_flip.sv
rtl/ff_list.sv
rtl/ff_list_ctrl.sv
rtl/ff_scl.sv
rtl/ff_sc_core.sv
