# =============================================================================
# tools/gate_errlog.mk
# Gate-level runs of the error logger
# =============================================================================

# The routed netlist of make pnr-errlog runs the same way, with both variables
# given on the command line
GATE_ERRLOG_NETLIST ?= $(BUILD)/synth_errlog/bgw_errlog_top.v
GATE_ERRLOG_DIR     ?= $(BUILD)/gate_errlog
GATE_ERRLOG_MODULE  ?= test_errlog_top
GATE_ERRLOG_TESTS   ?= \.latency_figures$$

# The netlist's module is renamed in the run folder, and dv/tb/tb_errlog_gate.sv
# takes the RTL top's name around it. The event log's macros run on their
# behavioural model. The invariants that the RTL suites bind into the top
# reach into its hierarchy, so they are left out.
GATE_ERRLOG_RENAMED = $(1)/bgw_errlog_top_netlist.v
GATE_ERRLOG_SOURCES = $(RTL_DIR)/bgw_el_pkg.sv $(CURDIR)/dv/tb/fakeregfile_64x64.sv \
  $(abspath $(call GATE_ERRLOG_RENAMED,$(1))) $(CURDIR)/dv/tb/tb_errlog_gate.sv

# $(call gate_errlog_netlist,build dir)
define gate_errlog_netlist
	@test -f $(GATE_ERRLOG_NETLIST) || (echo "no $(GATE_ERRLOG_NETLIST), run make synth-errlog"; exit 1)
	@mkdir -p $(1)
	@sed 's/^module bgw_errlog_top *(/module bgw_errlog_top_netlist(/' $(GATE_ERRLOG_NETLIST) \
	  > $(call GATE_ERRLOG_RENAMED,$(1))
	@grep -q '^module bgw_errlog_top_netlist(' $(call GATE_ERRLOG_RENAMED,$(1)) \
	  || (echo "netlist top not renamed"; exit 1)
endef

.PHONY: gate-errlog gate-errlog-reset gate-errlog-top

gate-errlog: gate-errlog-reset gate-errlog-top

# Four-state from X through a power-on and a warm reset, with every control
# output known and at rest, and an ID read after each
gate-errlog-reset:
	$(call gate_errlog_netlist,$(GATE_ERRLOG_DIR)/reset)
	@rm -f $(GATE_ERRLOG_DIR)/reset/sim.log $(GATE_ERRLOG_DIR)/reset/sim.rc
	$(call sim_gate_plain,$(GATE_ERRLOG_DIR)/reset,tb_errlog_gate_reset, \
	  $(call GATE_ERRLOG_SOURCES,$(GATE_ERRLOG_DIR)/reset) $(CURDIR)/dv/tb/tb_errlog_gate_reset.sv)
	@test "$$(cat $(GATE_ERRLOG_DIR)/reset/sim.rc)" = 0 && grep -q "^PASS" $(GATE_ERRLOG_DIR)/reset/sim.log \
	  || (grep -m 20 -E "^(ERROR|FATAL|FAIL)" $(GATE_ERRLOG_DIR)/reset/sim.log; exit 1)
	@grep "^PASS" $(GATE_ERRLOG_DIR)/reset/sim.log

# One top-level test of tb_errlog against the reference model, as on the RTL.
# Other tests run with GATE_ERRLOG_MODULE and GATE_ERRLOG_TESTS.
gate-errlog-top:
	$(call gate_errlog_netlist,$(GATE_ERRLOG_DIR)/top)
	$(call sim_gate,$(GATE_ERRLOG_DIR)/top,tb_errlog,$(GATE_ERRLOG_MODULE), \
	  $(call GATE_ERRLOG_SOURCES,$(GATE_ERRLOG_DIR)/top) $(CURDIR)/dv/tb/tb_errlog.sv,$(SEED), \
	  $(GATE_ERRLOG_TESTS))
	@$(PYTHON) dv/check_results.py $(GATE_ERRLOG_DIR)/top/results.xml
