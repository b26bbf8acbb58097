# =============================================================================
# tools/synth_errlog.mk
# Synthesis and timing of the error logger
# =============================================================================

# The event log's RAM goes into two 64 x 64 register-file macros, whose
# library replaces the BISR image RAM's and stays last for the time unit
ERRLOG_SYNTH_DIR    = $(BUILD)/synth_errlog
ERRLOG_SYNTH_STEM   = $(ERRLOG_SYNTH_DIR)/bgw_errlog_top
ERRLOG_UNITS_STEM   = $(ERRLOG_SYNTH_DIR)/bgw_errlog_units
ERRLOG_SYNTH_LIBS  := $(filter-out %/fakeram_256x128.lib,$(SYNTH_LIBS)) \
                      $(ASAP7_LIB_DIR)/fakeregfile_64x64.lib
ERRLOG_MACRO       := fakeregfile_64x64
ERRLOG_MACRO_COUNT := 2

.PHONY: synth-errlog

# The flat netlist gives the figures of the top and feeds the gate-level runs.
# A second run keeps the five units apart for their cells, area and paths.
synth-errlog:
	@mkdir -p $(ERRLOG_SYNTH_DIR)
	SYNTH_LIBS="$(ERRLOG_SYNTH_LIBS)" gatesyn tools/synth.tcl bgw_errlog_top syn/bgw_errlog.sdc \
	  $(ERRLOG_F) $(ERRLOG_SYNTH_STEM) rtl \
	  > $(ERRLOG_SYNTH_STEM).log 2>&1 || (tail -20 $(ERRLOG_SYNTH_STEM).log; exit 1)
	@grep -E "FLOW-040" $(ERRLOG_SYNTH_STEM).log || (echo "no timing summary in bgw_errlog_top.log"; exit 1)
	@grep -E "SDC-002" $(ERRLOG_SYNTH_STEM).log && (echo "constraints not applied"; exit 1) || true
	@test "$$(grep -c '^ *$(ERRLOG_MACRO) ' $(ERRLOG_SYNTH_STEM).v)" = "$(ERRLOG_MACRO_COUNT)" \
	  || (echo "event log RAM not mapped to $(ERRLOG_MACRO_COUNT) macros"; exit 1)
	SYNTH_LIBS="$(ERRLOG_SYNTH_LIBS)" gatesyn tools/synth_errlog.tcl bgw_errlog_top syn/bgw_errlog.sdc \
	  $(ERRLOG_F) $(ERRLOG_UNITS_STEM) rtl \
	  > $(ERRLOG_UNITS_STEM).log 2>&1 || (tail -20 $(ERRLOG_UNITS_STEM).log; exit 1)
	@grep -E "FLOW-040" $(ERRLOG_UNITS_STEM).log
	@sed -n '2,/^$$/p' $(ERRLOG_UNITS_STEM).rpt
