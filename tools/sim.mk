# =============================================================================
# tools/sim.mk
# Simulator, synthesis-reader and lint commands
# =============================================================================

PYTHON        ?= python3
ifndef BGW_COCOTB_VPI
export BGW_COCOTB_VPI := $(shell cocotb-config --lib-name-path vpi icarus 2>/dev/null)
endif
COCOTB_VPI    := $(BGW_COCOTB_VPI)
COCOTB_LIBPY  := $(BGW_COCOTB_LIBPY)
COCOTB_ENTRY  := $(BGW_COCOTB_ENTRY)

# Random start state of each testbench's design (START_PART_<toplevel>), whose
# registers and memories run in two states from a draw of START_SEED
START_SEED ?=
sim_start = --two-state=random:$(or $(START_SEED),$(1)) \
  $(addprefix --two-state-module ,$(or $(START_PART_$(2)),$(error no START_PART_$(2))))

# Threads of one simulator run. The simulator otherwise takes every core
# for its build and its run, and the parallel suites then oversubscribed
# the machine; parallel work comes from the make jobs instead.
SIM_THREADS ?= 1
sim_threads  = --threads $(SIM_THREADS) --build-threads $(SIM_THREADS)

# cocotb run on the simulator
# $(call sim_cocotb,build dir,toplevel,test modules,source arguments,seed,test filter)
define sim_cocotb
	@mkdir -p $(1)
	@rm -f $(1)/results.xml
	@echo "sim: $(2) [$(3)] in $(1)"
	-@cd $(1) && PYGPI_PYTHON_BIN=$$(which $(PYTHON)) \
	  COCOTB_TEST_MODULES=$(3) COCOTB_TOPLEVEL=$(2) COCOTB_RANDOM_SEED=$(5) \
	  COCOTB_TEST_FILTER='$(or $(TEST_FILTER),$(6))' \
	  GPI_USERS="$(COCOTB_LIBPY);$(COCOTB_ENTRY)" \
	  PYTHONPATH=$(CURDIR)/dv:$(CURDIR)/dv/tests:$$PYTHONPATH \
	  BGW_ROOT=$(CURDIR) \
	  poppy sim $(sim_threads) --top $(2) --timescale 1ns/1ps -vpi $(COCOTB_VPI) --seed $(5) \
	    $(call sim_start,$(5),$(2)) -I$(RTL_DIR) $(4) > sim.log 2>&1; echo $$? > sim.rc
endef

# Elaboration by the synthesis reader: no latch, loop, undriven or multiply driven net
# $(call elab_check,top,file list)
define elab_check
	gatesyn lint --top $(1) --rules chip --no-latches -I rtl -F $(2)
endef

# The same check with the clock-gate wrapper as a black box, because its latch
# is the library's integrated clock-gating cell and the only latch allowed
# $(call elab_check_gated,top,file list,clock-gate module)
define elab_check_gated
	gatesyn lint --top $(1) --rules chip --no-latches --blackbox $(3) -I rtl -F $(2)
endef
