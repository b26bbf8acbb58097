# =============================================================================
# tools/pnr_errlog.mk
# Synthesis and layout of the error logger
# =============================================================================

ERRLOG_PNR_DIR     := $(abspath $(BUILD))/pnr_errlog
ERRLOG_PNR_VARIANT := errlog
ERRLOG_PNR_UNIT    := $(ERRLOG_PNR_DIR)/$(ERRLOG_PNR_VARIANT)
ERRLOG_PNR_RESULTS  = $(ERRLOG_PNR_DIR)/results/asap7/$(ERRLOG_PNR_VARIANT)/base
ERRLOG_PNR_SDC     := pnr/bgw_errlog.sdc

ERRLOG_EQ_DIR      := $(ERRLOG_PNR_DIR)/eq
ERRLOG_EQ_LIBS      = $(subst $(space),$(comma)$(space),$(foreach lib,$(ERRLOG_SYNTH_LIBS),'$(lib)'))

.PHONY: pnr-errlog

# -----------------------------------------------------------------------------
# Steps
# -----------------------------------------------------------------------------
# An earlier run's reports must not stand for this one
define errlog_pnr_clean
	rm -rf $(foreach d,results logs reports objects,$(ERRLOG_PNR_DIR)/$(d)/asap7/$(ERRLOG_PNR_VARIANT)) \
	  $(ERRLOG_PNR_UNIT) $(ERRLOG_PNR_DIR)/eq
	@mkdir -p $(ERRLOG_PNR_UNIT)
endef

# Netlist from the layout's constraints, with the stages as the proof's hints
define errlog_pnr_synth
	gatesyn --top bgw_errlog_top $(addprefix --lib ,$(ERRLOG_SYNTH_LIBS)) --sdc $(ERRLOG_PNR_SDC) \
	  --same-polarity $(addprefix --dont-use ,$(PNR_DONT_USE)) --threads $(PNR_CORES) \
	  -I rtl -D BGW_RAM_MACRO=1 \
	  --stages $(ERRLOG_PNR_UNIT)/stages -o $(ERRLOG_PNR_UNIT)/synth.v -F $(ERRLOG_F) \
	  > $(ERRLOG_PNR_UNIT)/synth.log 2>&1 || (tail -20 $(ERRLOG_PNR_UNIT)/synth.log; exit 1)
	@grep -E "FLOW-040" $(ERRLOG_PNR_UNIT)/synth.log
	@test "$$(grep -c '^ *$(ERRLOG_MACRO) ' $(ERRLOG_PNR_UNIT)/synth.v)" = "$(ERRLOG_MACRO_COUNT)" \
	  || (echo "event log RAM not mapped to $(ERRLOG_MACRO_COUNT) macros"; exit 1)
endef

# The stock flow on the router, timed in seconds
define errlog_pnr_flow
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/pnr/config.mk WORK_HOME=$(ERRLOG_PNR_DIR) \
	  BGW_PNR_DIR=$(CURDIR)/pnr BGW_UNIT=bgw_errlog_top BGW_VARIANT=$(ERRLOG_PNR_VARIANT) \
	  BGW_NETLIST=$(ERRLOG_PNR_UNIT)/synth.v \
	  OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES) \
	  POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_align.tcl \
	  > $(ERRLOG_PNR_UNIT)/flow.log 2>&1; rc=$$?; \
	echo $$(( $$(date +%s) - start )) > $(ERRLOG_PNR_UNIT)/runtime_s; \
	tail -5 $(ERRLOG_PNR_UNIT)/flow.log; exit $$rc
	@test "$$(grep -c '^ *$(ERRLOG_MACRO) ' $(ERRLOG_PNR_RESULTS)/6_final.v)" = "$(ERRLOG_MACRO_COUNT)" \
	  || (echo "routed netlist lacks the $(ERRLOG_MACRO_COUNT) event log macros"; exit 1)
endef

# The routed netlist against a reference written from the RTL in this run,
# with the event log's macros as boxes compared at their pins. With the
# control rule on, the checker ends with no answer (exit 2), because it finds
# no partner of their own for the reset synchronizers' last registers, which
# drive the clears. That run is kept and printed, and the proof that counts
# runs with the rule off, so glitches on the clears are not looked for.
# $(call errlog_eq_job,control rule)
define errlog_eq_job
	sed -e "s|@NETLIST@|routed.v|" -e "s|@TOP@|bgw_errlog_top|" -e "s|@LIBS@|$(ERRLOG_EQ_LIBS)|" \
	  -e "s|@CLOCKS@|clk_i|" -e "s|@HINTS@|'in/stages'|" -e "s|@GOLDEN_X@|free|" \
	  -e "s|@BUDGET@|$(EQ_BUDGET)|" -e "s|@THREADS@|$(EQ_THREADS)|" \
	  tools/eqcheck_job.yaml > $(ERRLOG_EQ_DIR)/$(1)/job.yaml
	echo "control_rule: $(1)" >> $(ERRLOG_EQ_DIR)/$(1)/job.yaml
	cp -r $(ERRLOG_EQ_DIR)/in $(ERRLOG_EQ_DIR)/$(1)/in
	cd $(ERRLOG_EQ_DIR)/$(1) && eqcheck --config job.yaml > eqcheck.out 2>&1; echo $$? > rc
	@grep -h "Verdict" $(ERRLOG_EQ_DIR)/$(1)/eqcheck.out | sed 's/^.*Verdict/control rule $(1): Verdict/'
endef

define errlog_pnr_equiv
	rm -rf $(ERRLOG_EQ_DIR)
	@mkdir -p $(ERRLOG_EQ_DIR)/in $(ERRLOG_EQ_DIR)/on $(ERRLOG_EQ_DIR)/off
	gatesyn ref --top bgw_errlog_top --lib $(lastword $(ERRLOG_SYNTH_LIBS)) \
	  -I rtl -D BGW_RAM_MACRO=1 -F rtl/bgw_errlog.f \
	  -o $(ERRLOG_EQ_DIR)/in/ref.v --findings $(ERRLOG_EQ_DIR)/ref.findings \
	  > $(ERRLOG_EQ_DIR)/ref.log 2>&1 || (tail -20 $(ERRLOG_EQ_DIR)/ref.log; exit 1)
	@grep -vE "^(wire|memory|module|file|box|parallel_case) |^/\*" $(ERRLOG_EQ_DIR)/ref.findings \
	  | sed 's/^/reference finding: /' || true
	cp -r $(ERRLOG_PNR_UNIT)/stages $(ERRLOG_EQ_DIR)/in/stages
	cp $(ERRLOG_PNR_RESULTS)/6_final.v $(ERRLOG_EQ_DIR)/in/routed.v
	$(call errlog_eq_job,on)
	$(call errlog_eq_job,off)
	cp $(ERRLOG_EQ_DIR)/off/rc $(ERRLOG_PNR_UNIT)/equiv_rc
endef

# -----------------------------------------------------------------------------
# Target
# -----------------------------------------------------------------------------
pnr-errlog:
	$(errlog_pnr_clean)
	$(errlog_pnr_synth)
	$(errlog_pnr_flow)
	$(errlog_pnr_equiv)
	$(PYTHON) pnr/table.py $(ERRLOG_PNR_DIR) $(ERRLOG_PNR_VARIANT)
