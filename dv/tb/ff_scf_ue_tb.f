-f rtl/ff_scf_ue.f
-f dv/tb/ff_tb.f
formal/ff_list_ptr_props.sv
