# =============================================================================
# dv/coverage/lbist.mk
# Logic test suites under Verilator with coverage
# =============================================================================

LB_COV_DIR      := $(abspath $(BUILD))/coverage_lbist
LB_VERILATOR    ?= verilator
LB_VERILATOR_COVERAGE ?= verilator_coverage

LB_COV_LIBDIR := $(BGW_COCOTB_LIBDIR)
LB_COV_MAIN   := $(BGW_COCOTB_SHARE)/lib/verilator/verilator.cpp
LB_COV_LIBPY  := $(BGW_COCOTB_LIBPY)
LB_COV_ENTRY  := $(BGW_COCOTB_ENTRY)

# Test plan cover points, bound into bgw_lbist_top and its bgw_tap, so only the
# harness builds them
LB_COVER := $(CURDIR)/dv/tb/bgw_cover_lbist.sv $(CURDIR)/dv/tb/bgw_cover_tap.sv
lb_cover  = $(if $(filter tb_lbist,$(1)),$(LB_COVER))

# Lint runs separately, so only errors stop a coverage build. Every variable
# starts at zero here, not in the random start state of the simulator runs,
# because Verilator draws it for the harness as well and then evaluates the
# design's assertions at time zero, before any reset is seen.
LB_COV_FLAGS := -cc --exe --vpi --prefix Vtop -o Vtop --public-flat-rw \
  --timescale 1ns/1ps --assert --coverage-line --coverage-user \
  --unroll-count 4 --unroll-stmts 200 -fno-inline \
  -Wno-fatal -Wno-lint -Wno-style -Wno-SYMRSVDWORD -Wno-MULTIDRIVEN \
  -LDFLAGS "-Wl,-rpath,$(LB_COV_LIBDIR) -L$(LB_COV_LIBDIR) -lcocotbvpi_verilator"
LB_COV_OPT ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# The Verilator runtime takes most of a model's compile time and is the same
# for every model, so it is compiled once and copied into each model folder
LB_RUNTIME      := $(LB_COV_DIR)/runtime
LB_RUNTIME_OBJS := verilated.o verilated_cov.o verilated_covergroup.o verilated_dpi.o \
                   verilated_threads.o verilated_vpi.o

# One model per toplevel and parameter set. The boot suite's expected
# signature is left out of the model name, so the model script runs only
# when that model is built, and that model depends on the script instead.
lb_empty :=
lb_space := $(lb_empty) $(lb_empty)
lb_params = $(filter-out -GBootExpect=%,$(filter -G%,$(1)))
lb_model  = $(LB_COV_DIR)/model/$(1)$(subst $(lb_space),,$(subst =,-,$(call lb_params,$(2))))

$(LB_RUNTIME)/stamp: $(LB_COV_MAIN) $(CURDIR)/dv/coverage/lbist.mk
	@rm -rf $(LB_RUNTIME)
	@mkdir -p $(LB_RUNTIME)
	@echo "verilator: runtime in $(LB_RUNTIME)"
	@$(LB_VERILATOR) $(LB_COV_FLAGS) -Mdir $(LB_RUNTIME) --top-module bgw_clk_mux \
	  $(RTL_DIR)/bgw_clk_mux.sv $(LB_COV_MAIN) > $(LB_RUNTIME)/verilator.log 2>&1
	@$(MAKE) -s -C $(LB_RUNTIME) $(par_jobs) -f Vtop.mk $(LB_COV_OPT) \
	  $(LB_RUNTIME_OBJS) > $(LB_RUNTIME)/compile.log 2>&1 || (tail -n 20 $(LB_RUNTIME)/compile.log; exit 1)
	@touch $@

define lb_cov_build
LB_COV_MODELS += $(1)
$(1)/Vtop: $(LBIST_FILES) $(filter %.sv,$(3)) $(call lb_cover,$(2)) $(LB_RUNTIME)/stamp \
            $(if $(filter -GBootExpect=%,$(3)),$(CURDIR)/dv/model/lbist_model.py)
	@rm -rf $(1)
	@mkdir -p $(1)
	@echo "verilator: $(2) $(call lb_params,$(3)) in $(1)"
	@start=$$$$(date +%s); \
	$(LB_VERILATOR) $(LB_COV_FLAGS) -Mdir $(1) --top-module $(2) -I$(RTL_DIR) \
	  $(LBIST_FILES) $(call lb_cover,$(2)) $(filter-out +% -G%,$(3)) \
	  $$$$($(PYTHON) dv/coverage/lbist_report.py params $(filter -G%,$(3))) $(LB_COV_MAIN) \
	  > $(1)/verilator.log 2>&1 && \
	cp $(addprefix $(LB_RUNTIME)/,$(LB_RUNTIME_OBJS)) $(1)/ && \
	$(MAKE) -s -C $(1) $(par_jobs) -f Vtop.mk $(LB_COV_OPT) Vtop > $(1)/compile.log 2>&1; \
	status=$$$$?; echo $$$$(( $$$$(date +%s) - start )) > $(1)/build.time; \
	if [ $$$$status -ne 0 ]; then tail -n 20 $(1)/verilator.log $(1)/compile.log; exit 1; fi
endef

# -----------------------------------------------------------------------------
# One target for each suite: coverage-lbist-<suite>
# $(call lbist_cov_suite,name,toplevel,test modules,sources and parameters,test filter)
# -----------------------------------------------------------------------------
LB_COV_SUITES :=

define lbist_cov_suite
$(if $(filter $(call lb_model,$(2),$(4)),$(LB_COV_MODELS)),,\
  $(eval $(call lb_cov_build,$(call lb_model,$(2),$(4)),$(2),$(4))))
LB_COV_SUITES += $(1)
.PHONY: coverage-lbist-$(1)
coverage-lbist-$(1): $(call lb_model,$(2),$(4))/Vtop
	@mkdir -p $(LB_COV_DIR)/$(1)
	@rm -f $(LB_COV_DIR)/$(1)/results.xml $(LB_COV_DIR)/$(1)/coverage.dat
	@echo "coverage: $(2) [$(3)] in $(LB_COV_DIR)/$(1)"
	-@cd $(LB_COV_DIR)/$(1) && start=$$$$(date +%s) && PYGPI_PYTHON_BIN=$$$$(which $(PYTHON)) \
	  COCOTB_TEST_MODULES=$(3) COCOTB_TOPLEVEL=$(2) COCOTB_RANDOM_SEED=$(SEED) \
	  COCOTB_TEST_FILTER='$$(or $$(TEST_FILTER),$(subst $$,$$$$,$(5)))' COCOTB_TRUST_INERTIAL_WRITES=1 \
	  GPI_USERS="$(LB_COV_LIBPY);$(LB_COV_ENTRY)" \
	  PYTHONPATH=$(CURDIR)/dv:$(CURDIR)/dv/tests:$$$$PYTHONPATH BGW_ROOT=$(CURDIR) \
	  $(call lb_model,$(2),$(4))/Vtop $(filter +%,$(4)) +verilator+error+limit+1000 \
	  > sim.log 2>&1; echo $$$$? > sim.rc; echo $$$$(( $$$$(date +%s) - start )) > run.time
	@$(PYTHON) dv/coverage/lbist_report.py suite $(LB_COV_DIR)/$(1)
endef

# -----------------------------------------------------------------------------
# Every suite, then merge, report and check
# -----------------------------------------------------------------------------
.PHONY: coverage-lbist

coverage-lbist: $(LB_RUNTIME)/stamp
	@mkdir -p $(LB_COV_DIR)/model
	@rm -f $(foreach s,$(LB_COV_SUITES),$(LB_COV_DIR)/$(s)/results.xml $(LB_COV_DIR)/$(s)/coverage.dat)
	@date +%s > $(LB_COV_DIR)/start.time
	-@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k $(par_jobs) $(addprefix coverage-lbist-,$(LB_COV_SUITES))
	@status=0; \
	echo "summary of $(words $(LB_COV_SUITES)) logic test suites under Verilator:"; \
	for suite in $(LB_COV_SUITES); do \
	  out=$$($(PYTHON) dv/coverage/lbist_report.py suite $(LB_COV_DIR)/$$suite) || status=1; \
	  echo "$$out" | tail -1; \
	done; \
	data=$$(ls $(foreach s,$(LB_COV_SUITES),$(LB_COV_DIR)/$(s)/coverage.dat) 2>/dev/null); \
	$(LB_VERILATOR_COVERAGE) --write $(LB_COV_DIR)/merged.dat $$data && \
	$(LB_VERILATOR_COVERAGE) --write-info $(LB_COV_DIR)/merged.info $(LB_COV_DIR)/merged.dat && \
	rm -rf $(LB_COV_DIR)/annotated && \
	$(LB_VERILATOR_COVERAGE) --annotate $(LB_COV_DIR)/annotated --annotate-all \
	  $(LB_COV_DIR)/merged.dat > $(LB_COV_DIR)/annotate.log || status=1; \
	$(PYTHON) dv/coverage/lbist_report.py report $(LB_COV_DIR)/merged.dat || status=1; \
	echo "wall time: $$(( $$(date +%s) - $$(cat $(LB_COV_DIR)/start.time) )) s"; \
	exit $$status
