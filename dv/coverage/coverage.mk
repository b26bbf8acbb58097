# =============================================================================
# dv/coverage/coverage.mk
# cocotb suites under Verilator with coverage
# =============================================================================

VERILATOR          ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
COV_DIR            := $(abspath $(BUILD))/coverage

COV_LIBDIR := $(BGW_COCOTB_LIBDIR)
COV_MAIN   := $(BGW_COCOTB_SHARE)/lib/verilator/verilator.cpp
COV_LIBPY  := $(BGW_COCOTB_LIBPY)
COV_ENTRY  := $(BGW_COCOTB_ENTRY)

# Test plan cover points, bound into the units; the collar's only where a
# collar is built
COVER_FILES  := $(addprefix $(CURDIR)/dv/tb/bgw_cover_,march.sv collect.sv analyze.sv \
                  fuse_load.sv fuse_prog.sv tap.sv top.sv)
COVER_COLLAR := $(CURDIR)/dv/tb/bgw_cover_collar.sv
cover_files   = $(COVER_FILES) $(if $(filter %/bgw_collar.sv,$(1)),$(COVER_COLLAR))

# Lint runs separately, so only errors stop a coverage build. Loops are left
# rolled and modules are not inlined, because otherwise the 136 collars of the
# slice each get their own copy, and one slice model took about 10 GB and
# twenty minutes to convert into 1.3 GB of C++.
COV_FLAGS := -cc --exe --vpi --prefix Vtop -o Vtop \
  --timescale 1ns/1ps --assert --coverage-line --coverage-user \
  --unroll-count 4 --unroll-stmts 200 -fno-inline \
  -Wno-fatal -Wno-lint -Wno-style -Wno-SYMRSVDWORD -Wno-MULTIDRIVEN \
  -LDFLAGS "-Wl,-rpath,$(COV_LIBDIR) -L$(COV_LIBDIR) -lcocotbvpi_verilator"

# Every signal is public in a unit model. In the slice model only the
# harness's ports are. A net that cocotb may write is an input to Verilator,
# so every public net inside the harness put all 136 collars in the logic
# evaluated at each call of the model, which held the slice at 10 to 25
# cycles a second.
cov_public = $(if $(filter tb_slice,$(1)),$(CURDIR)/dv/coverage/slice_public.vlt,--public-flat-rw)

# Verilator writes the code of every instance separately, so each collar adds
# about 4 MB of C++, and its fail-reduction tree costs about 175 us a cycle
# without optimization. The slice model therefore places collars only on the
# groups that its suites test (0 to 4) and is compiled with -O1. The other
# groups keep their macro models and repair chains.
COV_COLLAR_GROUPS ?= 31
cov_slice_params   = $(if $(filter tb_slice,$(1)),-GCollarGroups=$(COV_COLLAR_GROUPS))

COV_OPT       ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
COV_SLICE_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
cov_opt        = $(if $(filter tb_slice,$(1)),$(COV_SLICE_OPT),$(COV_OPT))

# One model per toplevel and parameter set, shared by the suites that differ
# only in test modules, filter or plusargs
cov_empty :=
cov_space := $(cov_empty) $(cov_empty)
cov_model  = $(COV_DIR)/model/$(1)$(subst $(cov_space),,$(subst =,-,$(filter -G%,$(2) \
               $(call cov_slice_params,$(1)))))

# The Verilator runtime is compiled once, by dv/coverage/lbist.mk, which is
# read first, and copied into each model folder
define cov_build
COV_MODELS += $(1)
$(1)/Vtop: $(RTL_FILES) $(filter %.sv,$(3)) $(call cover_files,$(3)) $(COV_MAIN) \
            $(CURDIR)/dv/coverage/coverage.mk $(CURDIR)/dv/coverage/slice_public.vlt \
            $(LB_RUNTIME)/stamp
	@mkdir -p $(1)
	@echo "verilator: $(2) $(filter -G%,$(3)) in $(1)"
	@start=$$$$(date +%s); \
	$(VERILATOR) $(COV_FLAGS) $(call cov_public,$(2)) -Mdir $(1) --top-module $(2) -I$(RTL_DIR) \
	  $(RTL_FILES) $(call cover_files,$(3)) $(filter-out +%,$(3)) $(call cov_slice_params,$(2)) \
	  $(COV_MAIN) > $(1)/verilator.log 2>&1 && \
	cp $(addprefix $(LB_RUNTIME)/,$(LB_RUNTIME_OBJS)) $(1)/ && \
	$(MAKE) -s -C $(1) $(par_jobs) -f Vtop.mk $(call cov_opt,$(2)) Vtop > $(1)/compile.log 2>&1; \
	status=$$$$?; echo $$$$(( $$$$(date +%s) - start )) > $(1)/build.time; \
	if [ $$$$status -ne 0 ]; then tail -n 20 $(1)/verilator.log $(1)/compile.log; exit 1; fi
endef

# $(call cov_suite,name,toplevel,test modules,sources and parameters,test filter)
define cov_suite
$(if $(filter $(call cov_model,$(2),$(4)),$(COV_MODELS)),,\
  $(eval $(call cov_build,$(call cov_model,$(2),$(4)),$(2),$(4))))
$(if $(filter tb_slice,$(2)),,$(eval COV_UNIT_SUITES += $(1)))
.PHONY: cov-$(1)
cov-$(1): $(call cov_model,$(2),$(4))/Vtop
	@mkdir -p $(COV_DIR)/$(1)
	@rm -f $(COV_DIR)/$(1)/results.xml $(COV_DIR)/$(1)/coverage.dat
	@echo "coverage: $(2) [$(3)] in $(COV_DIR)/$(1)"
	-@cd $(COV_DIR)/$(1) && start=$$$$(date +%s) && PYGPI_PYTHON_BIN=$$$$(which $(PYTHON)) \
	  COCOTB_TEST_MODULES=$(3) COCOTB_TOPLEVEL=$(2) COCOTB_RANDOM_SEED=$(SEED) \
	  COCOTB_TEST_FILTER='$(or $(TEST_FILTER),$(5))' COCOTB_TRUST_INERTIAL_WRITES=1 \
	  GPI_USERS="$(COV_LIBPY);$(COV_ENTRY)" \
	  PYTHONPATH=$(CURDIR)/dv:$(CURDIR)/dv/tests:$$$$PYTHONPATH BGW_ROOT=$(CURDIR) \
	  $(call cov_model,$(2),$(4))/Vtop $(filter +%,$(4)) +verilator+error+limit+1000 \
	  > sim.log 2>&1; echo $$$$? > sim.rc; echo $$$$(( $$$$(date +%s) - start )) > run.time
	@$(PYTHON) dv/coverage/coverage.py suite $(COV_DIR)/$(1)
endef

# -----------------------------------------------------------------------------
# Suites in parallel, then merge, report and check. coverage-top runs the
# unit suites and the slice suites of COV_SLICE_SUITES, which between them
# must reach every RTL file and every cover point of the test plan.
# coverage-slice runs every suite of the memory BISR on a slice model with
# collars on every group, coverage-units the unit suites alone.
# -----------------------------------------------------------------------------
.PHONY: coverage coverage-top coverage-slice coverage-units

# $(call cov_all,suites,scope)
define cov_all
	@mkdir -p $(COV_DIR)/model
	@rm -f $(foreach s,$(1),$(COV_DIR)/$(s)/results.xml $(COV_DIR)/$(s)/coverage.dat)
	-@$(MAKE) --no-print-directory -k $(par_jobs) $(addprefix cov-,$(1))
	@status=0; \
	echo "summary of $(words $(1)) suites under Verilator:"; \
	for suite in $(1); do \
	  out=$$($(PYTHON) dv/coverage/coverage.py suite $(COV_DIR)/$$suite) || status=1; \
	  echo "$$out" | tail -1; \
	done; \
	data=$$(ls $(foreach s,$(1),$(COV_DIR)/$(s)/coverage.dat) 2>/dev/null); \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $$data && \
	$(VERILATOR_COVERAGE) --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat && \
	rm -rf $(COV_DIR)/annotated && \
	$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated --annotate-all \
	  $(COV_DIR)/merged.dat > $(COV_DIR)/annotate.log || status=1; \
	$(PYTHON) dv/coverage/coverage.py report $(COV_DIR)/merged.dat --scope $(2) || status=1; \
	exit $$status
endef

# CI runs the unit scope. The top scope adds the slice suites of
# COV_SLICE_SUITES on the reduced slice model and takes about an hour.
coverage: coverage-units

coverage-top: $(LB_RUNTIME)/stamp
	$(call cov_all,$(COV_SLICE_SUITES) $(COV_UNIT_SUITES),slice)

# Every suite needs collars on every group
coverage-slice:
	@$(MAKE) --no-print-directory coverage-every COV_COLLAR_GROUPS=131071

.PHONY: coverage-every
coverage-every: $(LB_RUNTIME)/stamp
	$(call cov_all,$(BISR_SUITES) $(COV_EXTRA_SUITES),slice)

coverage-units: $(LB_RUNTIME)/stamp
	$(call cov_all,$(COV_UNIT_SUITES),units)
