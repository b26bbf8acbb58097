# =============================================================================
# tools/synth.mk
# Synthesis of the controller and the collars
# =============================================================================

ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS    := $(addprefix $(ASAP7_LIB_DIR)/, \
                   asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                   asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                   asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                   asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                   asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                   fakeram_256x128.lib)
SYNTH_DIR     := $(BUILD)/synth

# $(call synth_run,name,top,sdc,file list,parameters)
define synth_run
	@mkdir -p $(SYNTH_DIR)
	SYNTH_LIBS="$(SYNTH_LIBS)" gatesyn tools/synth.tcl $(2) $(3) $(4) $(SYNTH_DIR)/$(1) rtl $(5) \
	  > $(SYNTH_DIR)/$(1).log 2>&1 || (tail -20 $(SYNTH_DIR)/$(1).log; exit 1)
	@grep -E "FLOW-040" $(SYNTH_DIR)/$(1).log || (echo "no timing summary in $(1).log"; exit 1)
endef

.PHONY: synth synth-top synth-collar synth-units
synth: synth-top synth-collar synth-units

# Each unit alone, for its cell count
synth-units:
	$(call synth_run,bgw_regs,bgw_regs,syn/bgw_top.sdc,rtl/bgw.f,)
	$(call synth_run,bgw_march,bgw_march,syn/bgw_top.sdc,rtl/bgw.f,)
	$(call synth_run,bgw_collect,bgw_collect,syn/bgw_top.sdc,rtl/bgw.f,)
	$(call synth_run,bgw_analyze,bgw_analyze,syn/bgw_top.sdc,rtl/bgw.f,)
	$(call synth_run,bgw_repair,bgw_repair,syn/bgw_top.sdc,rtl/bgw.f,)
	$(call synth_run,bgw_tap,bgw_tap,syn/bgw_top.sdc,rtl/bgw.f,)

synth-top:
	$(call synth_run,bgw_top,bgw_top,syn/bgw_top.sdc,rtl/bgw.f,)

synth-collar:
	$(call synth_run,bgw_collar_data,bgw_collar,syn/bgw_collar.sdc,rtl/bgw_collar.f, \
	  Depth=3 ReadLat=1 ReadLatMax=2)
	$(call synth_run,bgw_collar_tag,bgw_collar,syn/bgw_collar.sdc,rtl/bgw_collar.f, \
	  Group=16 Words=2048 Bits=72 Depth=3 ReadLat=2 ReadLatMax=2)
