# =============================================================================
# tools/pnr.mk
# Synthesis and layout of each unit
# =============================================================================

PNR_DIR      := $(abspath $(BUILD))/pnr
PNR_CORES    ?= 3
PNR_ROUTER   := $(shell command -v laypnr)
# The slow-corner libraries and RAM macro of the synthesis include
PNR_LIBS     := $(SYNTH_LIBS)

# The platform's own list of cells that the layout must not use
PNR_DONT_USE := '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'

# Units: top, file list and parameters
PNR_UNITS := march tap regs repair collar_data collar_tag collect analyze lbist

pnr_top_march        := bgw_march
pnr_top_tap          := bgw_tap
pnr_top_regs         := bgw_regs
pnr_top_repair       := bgw_repair
pnr_top_collect      := bgw_collect
pnr_top_analyze      := bgw_analyze
pnr_top_collar_data  := bgw_collar
pnr_top_collar_tag   := bgw_collar
pnr_params_collar_data := Depth=3 ReadLat=1 ReadLatMax=2
pnr_params_collar_tag  := Group=16 Words=2048 Bits=72 Depth=3 ReadLat=2 ReadLatMax=2

# Units whose figures time each corner against its own tree
PNR_CORNER_UNITS := march tap regs repair collar_data collar_tag collect analyze

pnr_list = $(or $(pnr_list_$(1)),$(if $(filter bgw_collar,$(pnr_top_$(1))),rtl/bgw_collar.f,rtl/bgw.f))
pnr_sdc  = $(or $(pnr_sdc_$(1)),pnr/bgw.sdc)

# -----------------------------------------------------------------------------
# Logic test subsystem
# -----------------------------------------------------------------------------
# The clock gate wrapper is read as its binding to the gating cell, as in
# make synth-lbist, and the gating cell leaves the barred list. The layout
# must keep exactly the two gates of the RTL.
pnr_top_lbist      := bgw_lbist_top
pnr_list_lbist     := $(PNR_DIR)/lbist/bgw_lbist_pnr.f
pnr_sdc_lbist      := pnr/bgw_lbist.sdc
pnr_dont_use_lbist := $(filter-out 'ICG*',$(PNR_DONT_USE))
pnr_gates_lbist    := 2
PNR_GATE_CELL      := ICGx1_ASAP7_75t_R

define pnr_prepare_lbist
	@mkdir -p $(PNR_DIR)/lbist
	@sed -e '/^bgw_clk_gate\.sv$$/d' -e 's|^|$(CURDIR)/rtl/|' rtl/bgw_lbist.f > $(pnr_list_lbist)
	@echo "$(CURDIR)/syn/bgw_clk_gate_asap7.sv" >> $(pnr_list_lbist)
endef

# $(call pnr_gates,unit,netlist): gating cells against the unit's own count
define pnr_gates
	@test "$$(grep -c '^ *$(PNR_GATE_CELL) ' $(2))" = "$(or $(pnr_gates_$(1)),0)" \
	  || (echo "$(2): $$(grep -c '^ *ICG' $(2)) gating cells, $(or $(pnr_gates_$(1)),0) expected"; exit 1)
endef

# $(call pnr_synth,unit): netlist for the layout, from the layout's constraints.
# The stages leave the netlist as it is and serve the equivalence checker as
# hints for the routed netlist.
define pnr_synth
	@mkdir -p $(PNR_DIR)/$(1)
	gatesyn --top $(pnr_top_$(1)) $(addprefix --lib ,$(PNR_LIBS)) --sdc $(call pnr_sdc,$(1)) \
	  --same-polarity $(addprefix --dont-use ,$(or $(pnr_dont_use_$(1)),$(PNR_DONT_USE))) --threads $(PNR_CORES) \
	  -I rtl -D BGW_RAM_MACRO=1 $(addprefix -G,$(pnr_params_$(1))) \
	  --stages $(PNR_DIR)/$(1)/stages -o $(PNR_DIR)/$(1)/synth.v -F $(call pnr_list,$(1)) \
	  > $(PNR_DIR)/$(1)/synth.log 2>&1 || (tail -20 $(PNR_DIR)/$(1)/synth.log; exit 1)
	@grep -E "FLOW-040" $(PNR_DIR)/$(1)/synth.log
endef

# $(call pnr_clean,unit): an earlier run's reports must not stand for this one
define pnr_clean
	rm -rf $(foreach d,results logs reports objects,$(PNR_DIR)/$(d)/asap7/$(1)) \
	  $(PNR_DIR)/$(1)/runtime_s $(PNR_DIR)/$(1)/equiv_rc $(PNR_DIR)/$(1)/stages
endef

# $(call pnr_flow,unit): the stock flow on the router, timed in seconds
define pnr_flow
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/pnr/config.mk WORK_HOME=$(PNR_DIR) \
	  BGW_PNR_DIR=$(CURDIR)/pnr BGW_UNIT=$(pnr_top_$(1)) BGW_VARIANT=$(1) \
	  BGW_NETLIST=$(PNR_DIR)/$(1)/synth.v \
	  OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES) \
	  POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_align.tcl \
	  $(if $(filter $(1),$(PNR_CORNER_UNITS)),POST_FINAL_REPORT_TCL=$(CURDIR)/tools/pnr_final.tcl) \
	  > $(PNR_DIR)/$(1)/flow.log 2>&1; rc=$$?; \
	echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/$(1)/runtime_s; \
	tail -5 $(PNR_DIR)/$(1)/flow.log; exit $$rc
endef

# $(call pnr_equiv,unit): the routed netlist against the RTL, with the stages
# of the layout's own synthesis as hints; the table reads the exit code
pnr_equiv_unit = $(if $(filter bgw_collar,$(pnr_top_$(1))),bgw_$(1),$(pnr_top_$(1)))

define pnr_equiv
	-$(MAKE) --no-print-directory equiv-routed UNIT=$(call pnr_equiv_unit,$(1)) \
	  NETLIST=$(PNR_DIR)/results/asap7/$(1)/base/6_final.v STAGES=$(PNR_DIR)/$(1)/stages; \
	  echo $$? > $(PNR_DIR)/$(1)/equiv_rc
endef

define pnr_unit
.PHONY: pnr-$(1)
pnr-$(1):
	$$(call pnr_clean,$(1))
	$$(call pnr_prepare_$(1))
	$$(call pnr_synth,$(1))
	$$(call pnr_gates,$(1),$(PNR_DIR)/$(1)/synth.v)
	$$(call pnr_flow,$(1))
	$$(call pnr_gates,$(1),$(PNR_DIR)/results/asap7/$(1)/base/6_final.v)
	$$(call pnr_equiv,$(1))
endef

$(foreach u,$(PNR_UNITS),$(eval $(call pnr_unit,$(u))))
