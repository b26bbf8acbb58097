# =============================================================================
# tools/gate_lbist.mk
# Gate-level runs of the logic test subsystem
# =============================================================================

# The routed netlist of make pnr-lbist runs the same way, with its path and a
# build folder of its own given on the command line
GATE_LBIST_NETLIST ?= $(BUILD)/synth/bgw_lbist_top.v
GATE_LBIST_MODULE  ?= test_lbist_run
GATE_LBIST_TESTS   ?= \.(good_slice_seeds|edge_schedule_handshake)$$
GATE_LBIST_MAXLEN  ?= 32

# The netlist's module is renamed in the run folder, and dv/tb/tb_lbist_gate.sv
# takes the RTL top's name around it. BGW_GATE_NETLIST leaves out the parts of
# the harness that reach into the RTL's hierarchy.
GATE_LBIST_RENAMED  = $(1)/bgw_lbist_top_netlist.v
GATE_LBIST_SOURCES  = +define+BGW_GATE_NETLIST \
  $(RTL_DIR)/bgw_lb_pkg.sv $(CURDIR)/dv/tb/tb_lbist_gate.sv \
  $(abspath $(call GATE_LBIST_RENAMED,$(1))) \
  $(CURDIR)/dv/tb/bgw_lb_slice_model.sv $(CURDIR)/dv/tb/bgw_lb_clock_monitor.sv \
  $(CURDIR)/dv/tb/tb_lbist.sv -GMaxLen=$(GATE_LBIST_MAXLEN)

# $(call gate_lbist_netlist,build dir)
define gate_lbist_netlist
	@test -f $(GATE_LBIST_NETLIST) || (echo "no $(GATE_LBIST_NETLIST), run make synth-lbist"; exit 1)
	@mkdir -p $(1)
	@sed 's/^module bgw_lbist_top *(/module bgw_lbist_top_netlist(/' $(GATE_LBIST_NETLIST) \
	  > $(call GATE_LBIST_RENAMED,$(1))
	@grep -q '^module bgw_lbist_top_netlist(' $(call GATE_LBIST_RENAMED,$(1)) \
	  || (echo "netlist top not renamed"; exit 1)
endef

.PHONY: gate-lbist gate-lbist-reset gate-lbist-run

gate-lbist: gate-lbist-reset gate-lbist-run

# Four-state from X, every control output known in reset and for 200 cycles
gate-lbist-reset:
	$(call gate_lbist_netlist,$(BUILD)/gate_lbist_reset)
	$(call sim_gate,$(BUILD)/gate_lbist_reset,tb_lbist,test_lbist_gate, \
	  $(call GATE_LBIST_SOURCES,$(BUILD)/gate_lbist_reset),$(SEED),)
	@$(PYTHON) dv/check_results.py $(BUILD)/gate_lbist_reset/results.xml

# LBIST runs against the reference model, as on the RTL. Other test modules of
# the harness run with GATE_LBIST_MODULE, GATE_LBIST_TESTS and the slice
# model's chain length GATE_LBIST_MAXLEN of their suite.
gate-lbist-run:
	$(call gate_lbist_netlist,$(BUILD)/gate_lbist_run)
	$(call sim_gate,$(BUILD)/gate_lbist_run,tb_lbist,$(GATE_LBIST_MODULE), \
	  $(call GATE_LBIST_SOURCES,$(BUILD)/gate_lbist_run),$(SEED),$(GATE_LBIST_TESTS))
	@$(PYTHON) dv/check_results.py $(BUILD)/gate_lbist_run/results.xml
