# =============================================================================
# tools/gate.mk
# Gate-level simulation of synthesized netlists
# =============================================================================

GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS    := $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_THREADS  ?= 3

# cocotb run of a netlist with the kit's cell models, four-state from X and
# with the cells' timing paths and checks off
# $(call sim_gate,build dir,toplevel,test modules,source arguments,seed,test filter)
define sim_gate
	@mkdir -p $(1)
	@rm -f $(1)/results.xml
	@echo "sim: $(2) [$(3)] gate level in $(1)"
	-@cd $(1) && PYGPI_PYTHON_BIN=$$(which $(PYTHON)) \
	  COCOTB_TEST_MODULES=$(3) COCOTB_TOPLEVEL=$(2) COCOTB_RANDOM_SEED=$(5) \
	  COCOTB_TEST_FILTER='$(or $(TEST_FILTER),$(6))' \
	  GPI_USERS="$(COCOTB_LIBPY);$(COCOTB_ENTRY)" \
	  PYTHONPATH=$(CURDIR)/dv:$(CURDIR)/dv/tests:$$PYTHONPATH \
	  BGW_ROOT=$(CURDIR) \
	  /usr/bin/time -f "wall %e s, peak %M kB" \
	  poppy sim --top $(2) --timescale-override 1ns/1ps -vpi $(COCOTB_VPI) --seed $(5) \
	    --threads $(GATE_THREADS) -nospecify -notimingchecks \
	    -I$(RTL_DIR) $(GATE_CELLS) $(4) > sim.log 2>&1; echo $$? > sim.rc
	@tail -1 $(1)/sim.log
endef

# A harness without cocotb, which runs far faster at gate level because the
# simulator's VPI is not loaded
# $(call sim_gate_plain,build dir,toplevel,source arguments)
define sim_gate_plain
	@mkdir -p $(1)
	@echo "sim: $(2) gate level in $(1)"
	-@cd $(1) && /usr/bin/time -f "wall %e s, peak %M kB" \
	  poppy sim --top $(2) --timescale-override 1ns/1ps \
	    --threads $(GATE_THREADS) -nospecify -notimingchecks \
	    -I$(RTL_DIR) $(GATE_CELLS) $(3) > sim.log 2>&1; echo $$? > sim.rc
	@tail -1 $(1)/sim.log
endef
