-f rtl/ff_scf.f
rtl/ff_scf_ue.sv
