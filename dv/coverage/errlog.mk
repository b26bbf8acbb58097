# =============================================================================
# dv/coverage/errlog.mk
# Error logger suites under Verilator with coverage
# =============================================================================

EL_COV_DIR      := $(abspath $(BUILD))/coverage_errlog
EL_COV_JOBS     ?= 2
EL_COV_CXX_JOBS ?= 2
EL_VERILATOR    ?= verilator
EL_VERILATOR_COVERAGE ?= verilator_coverage

EL_COV_LIBDIR := $(shell $(PYTHON) -m cocotb_tools.config --lib-dir 2>/dev/null)
EL_COV_MAIN   := $(shell $(PYTHON) -m cocotb_tools.config --share 2>/dev/null)/lib/verilator/verilator.cpp
EL_COV_LIBPY  := $(shell $(PYTHON) -m cocotb_tools.config --libpython 2>/dev/null)
EL_COV_ENTRY  := $(shell $(PYTHON) -m cocotb_tools.config --pygpi-entry-point 2>/dev/null)

# Test plan cover points, bound into bgw_errlog_top, so only its harness
# builds them
EL_COVER := $(CURDIR)/dv/tb/bgw_cover_errlog.sv
el_cover  = $(if $(filter tb_errlog,$(1)),$(EL_COVER))

# The invariants of bgw_el_props.sv are left out of the models. Verilator
# misreads the local variable of its lookup property and fails it at nearly
# every edge. The simulator runs of the same suites check every invariant.
EL_COV_SKIP := %/bgw_el_props.sv

# Lint runs separately, so only errors stop a coverage build. Every variable
# starts at zero, because Verilator evaluates the assertions at time zero,
# before any reset is seen.
EL_COV_FLAGS := -cc --exe --vpi --prefix Vtop -o Vtop --public-flat-rw \
  --timescale 1ns/1ps --assert --coverage-line --coverage-user \
  --unroll-count 4 --unroll-stmts 200 -fno-inline \
  -Wno-fatal -Wno-lint -Wno-style -Wno-SYMRSVDWORD -Wno-MULTIDRIVEN \
  -LDFLAGS "-Wl,-rpath,$(EL_COV_LIBDIR) -L$(EL_COV_LIBDIR) -lcocotbvpi_verilator"
EL_COV_OPT ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Verilator runtime, compiled once and copied into each model folder
EL_RUNTIME      := $(EL_COV_DIR)/runtime
EL_RUNTIME_OBJS := verilated.o verilated_cov.o verilated_covergroup.o verilated_dpi.o \
                   verilated_threads.o verilated_vpi.o

# One model per toplevel and parameter set
el_empty :=
el_space := $(el_empty) $(el_empty)
el_params = $(filter -G%,$(1))
el_model  = $(EL_COV_DIR)/model/$(1)$(subst $(el_space),,$(subst =,-,$(call el_params,$(2))))

$(EL_RUNTIME)/stamp: $(EL_COV_MAIN) $(CURDIR)/dv/coverage/errlog.mk
	@rm -rf $(EL_RUNTIME)
	@mkdir -p $(EL_RUNTIME)
	@echo "verilator: runtime in $(EL_RUNTIME)"
	@$(EL_VERILATOR) $(EL_COV_FLAGS) -Mdir $(EL_RUNTIME) --top-module bgw_warm_sync -I$(RTL_DIR) \
	  $(RTL_DIR)/bgw_sync.sv $(RTL_DIR)/bgw_warm_sync.sv $(EL_COV_MAIN) > $(EL_RUNTIME)/verilator.log 2>&1
	@$(MAKE) -s -C $(EL_RUNTIME) -j$(EL_COV_CXX_JOBS) -f Vtop.mk $(EL_COV_OPT) \
	  $(EL_RUNTIME_OBJS) > $(EL_RUNTIME)/compile.log 2>&1 || (tail -n 20 $(EL_RUNTIME)/compile.log; exit 1)
	@touch $@

define el_cov_build
EL_COV_MODELS += $(1)
$(1)/Vtop: $(ERRLOG_FILES) $(filter-out $(EL_COV_SKIP),$(filter %.sv,$(3))) $(call el_cover,$(2)) $(EL_RUNTIME)/stamp
	@rm -rf $(1)
	@mkdir -p $(1)
	@echo "verilator: $(2) $(call el_params,$(3)) in $(1)"
	@start=$$$$(date +%s); \
	$(EL_VERILATOR) $(EL_COV_FLAGS) -Mdir $(1) --top-module $(2) -I$(RTL_DIR) \
	  $(ERRLOG_FILES) $(call el_cover,$(2)) $(filter-out +% -G% $(EL_COV_SKIP),$(3)) \
	  $$$$($(PYTHON) dv/coverage/errlog_report.py params $(filter -G%,$(3))) $(EL_COV_MAIN) \
	  > $(1)/verilator.log 2>&1 && \
	cp $(addprefix $(EL_RUNTIME)/,$(EL_RUNTIME_OBJS)) $(1)/ && \
	$(MAKE) -s -C $(1) -j$(EL_COV_CXX_JOBS) -f Vtop.mk $(EL_COV_OPT) Vtop > $(1)/compile.log 2>&1; \
	status=$$$$?; echo $$$$(( $$$$(date +%s) - start )) > $(1)/build.time; \
	if [ $$$$status -ne 0 ]; then tail -n 20 $(1)/verilator.log $(1)/compile.log; exit 1; fi
endef

# -----------------------------------------------------------------------------
# One target for each suite: coverage-errlog-<suite>
# $(call errlog_cov_suite,name,toplevel,test modules,sources and parameters,test filter)
# -----------------------------------------------------------------------------
EL_COV_ALL :=

define errlog_cov_suite
$(if $(filter $(call el_model,$(2),$(4)),$(EL_COV_MODELS)),,\
  $(eval $(call el_cov_build,$(call el_model,$(2),$(4)),$(2),$(4))))
EL_COV_ALL += $(1)
.PHONY: coverage-errlog-$(1)
coverage-errlog-$(1): $(call el_model,$(2),$(4))/Vtop
	@mkdir -p $(EL_COV_DIR)/$(1)
	@rm -f $(EL_COV_DIR)/$(1)/results.xml $(EL_COV_DIR)/$(1)/coverage.dat
	@echo "coverage: $(2) [$(3)] in $(EL_COV_DIR)/$(1)"
	-@cd $(EL_COV_DIR)/$(1) && start=$$$$(date +%s) && PYGPI_PYTHON_BIN=$$$$(which $(PYTHON)) \
	  COCOTB_TEST_MODULES=$(3) COCOTB_TOPLEVEL=$(2) COCOTB_RANDOM_SEED=$(SEED) \
	  COCOTB_TEST_FILTER='$$(or $$(TEST_FILTER),$(5))' COCOTB_TRUST_INERTIAL_WRITES=1 \
	  GPI_USERS="$(EL_COV_LIBPY);$(EL_COV_ENTRY)" \
	  PYTHONPATH=$(CURDIR)/dv:$(CURDIR)/dv/tests:$$$$PYTHONPATH BGW_ROOT=$(CURDIR) \
	  $(call el_model,$(2),$(4))/Vtop $(filter +%,$(4)) +verilator+error+limit+1000 \
	  > sim.log 2>&1; echo $$$$? > sim.rc; echo $$$$(( $$$$(date +%s) - start )) > run.time
	@$(PYTHON) dv/coverage/errlog_report.py suite $(EL_COV_DIR)/$(1)
endef

# Every suite line of the logger read again, each as a coverage target. This
# file is included after dv/errlog.mk, whose ERRLOG_SUITES then holds the CI
# suites, so the long runs are left out.
errlog_suite = $(call errlog_cov_suite,$(1),$(2),$(3),$(subst $$,$$$$,$(4)),$(subst $$,$$$$,$(5)))
EL_CI_SUITES := $(ERRLOG_SUITES)
$(foreach f,$(sort $(wildcard dv/suites_errlog_*.mk)),$(eval include $(f)))
ERRLOG_SUITES    := $(EL_CI_SUITES)
ERRLOG_COV_SUITES := $(filter $(EL_CI_SUITES),$(EL_COV_ALL))

# -----------------------------------------------------------------------------
# Every suite, then merge, report and check
# -----------------------------------------------------------------------------
ERRLOG_COV_TARGETS := coverage-errlog

.PHONY: coverage-errlog

coverage-errlog:
	@mkdir -p $(EL_COV_DIR)/model
	@rm -f $(foreach s,$(ERRLOG_COV_SUITES),$(EL_COV_DIR)/$(s)/results.xml $(EL_COV_DIR)/$(s)/coverage.dat)
	@date +%s > $(EL_COV_DIR)/start.time
	-@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j$(EL_COV_JOBS) \
	  $(addprefix coverage-errlog-,$(ERRLOG_COV_SUITES))
	@status=0; \
	echo "summary of $(words $(ERRLOG_COV_SUITES)) error logger suites under Verilator:"; \
	for suite in $(ERRLOG_COV_SUITES); do \
	  out=$$($(PYTHON) dv/coverage/errlog_report.py suite $(EL_COV_DIR)/$$suite) || status=1; \
	  echo "$$out" | tail -1; \
	done; \
	data=$$(ls $(foreach s,$(ERRLOG_COV_SUITES),$(EL_COV_DIR)/$(s)/coverage.dat) 2>/dev/null); \
	$(EL_VERILATOR_COVERAGE) --write $(EL_COV_DIR)/merged.dat $$data && \
	$(EL_VERILATOR_COVERAGE) --write-info $(EL_COV_DIR)/merged.info $(EL_COV_DIR)/merged.dat && \
	rm -rf $(EL_COV_DIR)/annotated && \
	$(EL_VERILATOR_COVERAGE) --annotate $(EL_COV_DIR)/annotated --annotate-all \
	  $(EL_COV_DIR)/merged.dat > $(EL_COV_DIR)/annotate.log || status=1; \
	$(PYTHON) dv/coverage/errlog_report.py report $(EL_COV_DIR)/merged.dat || status=1; \
	echo "wall time: $$(( $$(date +%s) - $$(cat $(EL_COV_DIR)/start.time) )) s"; \
	exit $$status

# -----------------------------------------------------------------------------
# Mutants of the logger's units, one make target a row
# -----------------------------------------------------------------------------
MUTANT_UNITS_ERRLOG ?= el_ingress el_track el_retire el_log el_regs
MUTANT_ROWS_ERRLOG   = $(shell awk -F'\t' 'NR > 1 && index(" $(MUTANT_UNITS_ERRLOG) ", " " $$2 " ") { print $$1 }' dv/mutants/mutants_errlog.tsv)

ERRLOG_MUTANT_TARGETS := mutants-errlog

.PHONY: mutants-errlog

mutants-errlog:
	-@$(MAKE) --no-print-directory -k $(par_jobs) $(addprefix mutant-errlog-,$(MUTANT_ROWS_ERRLOG))
	@$(PYTHON) dv/mutants/mutants.py --table errlog summary --units $(MUTANT_UNITS_ERRLOG)

mutant-errlog-%:
	@$(PYTHON) dv/mutants/mutants.py --table errlog run --jobs 1 --limit $(MUTANT_LIMIT) \
	  --units $(MUTANT_UNITS_ERRLOG) --only $*
