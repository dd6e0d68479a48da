# synthesis settings: ASAP7 slow corner, RVT cells, LLR and FIFO macros
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM

SYNTH_CELL_LIBS := \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

SYNTH_MACROS := fakeram7_2048x39 fakeram7_256x32
SYNTH_MACRO_LIBS := $(foreach macro,$(SYNTH_MACROS),$(SYNTH_LIB_DIR)/$(macro).lib)
SYNTH_MACRO_LEFS := $(foreach macro,$(SYNTH_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)

# the platform's own list, which keeps the smallest drives and scan cells out
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_SDC := syn/ff_scf.sdc

SYNTH_TOPS := ff_scf_ue ff_scf_ue2 ff_sc_core
SYNTH_FILES_ff_scf_ue := rtl/ff_scf_ue.f
SYNTH_FILES_ff_scf_ue2 := rtl/ff_scf_ue2.f
SYNTH_FILES_ff_sc_core := rtl/ff_sc_core.f

# register budget of one core, compared by make synth: the plan's estimates of about 18,000 flops for
# SC-flip and 38,000 more for the list mode
SYNTH_REGISTER_BUDGET_ff_sc_core := 56000

SYNTH_LEFS := \
  $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef \
  $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(SYNTH_MACRO_LEFS)
