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
SYNTH_FLAGS   := $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) --same-polarity --threads 4 \
                 -D BGW_RAM_MACRO -I rtl

# $(call synth_run,name,top,sdc,file list,parameters)
define synth_run
	@mkdir -p $(SYNTH_DIR)
	gatesyn --top $(2) $(SYNTH_FLAGS) --sdc $(3) $(5) -F $(4) -o $(SYNTH_DIR)/$(1).v \
	  > $(SYNTH_DIR)/$(1).log 2>&1 || (tail -20 $(SYNTH_DIR)/$(1).log; exit 1)
	@grep -E "FLOW-04[0-6]|ERROR" $(SYNTH_DIR)/$(1).log || (echo "no timing summary in $(1).log"; exit 1)
endef

.PHONY: synth
synth:
	$(call synth_run,bgw_top,bgw_top,syn/bgw_top.sdc,rtl/bgw.f,)
	$(call synth_run,bgw_collar_data,bgw_collar,syn/bgw_collar.sdc,rtl/bgw_collar.f,)
	$(call synth_run,bgw_collar_tag,bgw_collar,syn/bgw_collar.sdc,rtl/bgw_collar.f, \
	  -G Words=2048 -G Bits=72 -G Depth=3 -G ReadLat=2 -G ReadLatMax=2)
