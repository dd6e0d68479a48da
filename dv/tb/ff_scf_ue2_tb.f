+define+FF_TB_UE2
-f rtl/ff_scf_ue2.f
-f dv/tb/ff_tb.f
dv/tb/ff_tb_axi_mem.sv
formal/ff_list_ptr_props.sv
