# =============================================================================
# tools/synth_lbist.mk
# Synthesis and timing of the logic test subsystem
# =============================================================================

# The clock gate wrapper is read as its binding to the library's integrated
# clock-gating cell, so the file list is rewritten in the synthesis folder.
LBIST_SYNTH_LIST  = $(SYNTH_DIR)/bgw_lbist_synth.f
LBIST_SYNTH_STEM  = $(SYNTH_DIR)/bgw_lbist_top
LBIST_GATE_CELL  := $(CURDIR)/syn/bgw_clk_gate_asap7.sv
LBIST_GATE_COUNT := 2

.PHONY: synth-lbist

synth-lbist:
	@mkdir -p $(SYNTH_DIR)
	@sed -e '/^bgw_clk_gate\.sv$$/d' -e 's|^|$(CURDIR)/rtl/|' rtl/bgw_lbist.f > $(LBIST_SYNTH_LIST)
	@echo "$(LBIST_GATE_CELL)" >> $(LBIST_SYNTH_LIST)
	SYNTH_LIBS="$(SYNTH_LIBS)" gatesyn tools/synth_lbist.tcl bgw_lbist_top syn/bgw_lbist.sdc \
	  $(LBIST_SYNTH_LIST) $(LBIST_SYNTH_STEM) rtl \
	  > $(LBIST_SYNTH_STEM).log 2>&1 || (tail -20 $(LBIST_SYNTH_STEM).log; exit 1)
	@grep -E "FLOW-040" $(LBIST_SYNTH_STEM).log || (echo "no timing summary in bgw_lbist_top.log"; exit 1)
	@grep -E "SDC-002" $(LBIST_SYNTH_STEM).log && (echo "constraints not applied"; exit 1) || true
	@test "$$(grep -c '^ *ICGx1_ASAP7_75t_R ' $(LBIST_SYNTH_STEM).v)" = "$(LBIST_GATE_COUNT)" \
	  || (echo "clock gates not mapped to the gating cell"; exit 1)
	@grep -A1 "^clock " $(LBIST_SYNTH_STEM).rpt | grep -v "^--"
