# =============================================================================
# Makefile
# Lint, tests and elaboration of the block
# =============================================================================

BUILD     ?= build
SEED      ?= 1
RTL_DIR   ?= $(CURDIR)/rtl
RTL_F     := rtl/bgw.f
COLLAR_F  := rtl/bgw_collar.f
LBIST_F   := rtl/bgw_lbist.f
RTL_FILES := $(addprefix $(RTL_DIR)/,$(shell cat $(RTL_F)))
LBIST_FILES := $(addprefix $(RTL_DIR)/,$(shell cat $(LBIST_F)))

# cocotb's libraries, looked up once and handed down to every sub-make,
# because each lookup starts the Python interpreter
PYTHON ?= python3
ifndef BGW_COCOTB_LIBDIR
export BGW_COCOTB_LIBDIR := $(shell $(PYTHON) -m cocotb_tools.config --lib-dir 2>/dev/null)
export BGW_COCOTB_SHARE  := $(shell $(PYTHON) -m cocotb_tools.config --share 2>/dev/null)
export BGW_COCOTB_LIBPY  := $(shell $(PYTHON) -m cocotb_tools.config --libpython 2>/dev/null)
export BGW_COCOTB_ENTRY  := $(shell $(PYTHON) -m cocotb_tools.config --pygpi-entry-point 2>/dev/null)
endif

# Job count: the cores that this process may use, which nproc reads from its
# CPU affinity. A make started inside a parallel make takes no count of its
# own and shares the job slots of the outer one.
JOBS     ?= $(shell nproc)
par_jobs  = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

include tools/sim.mk
include tools/synth.mk
include tools/synth_lbist.mk
include tools/synth_errlog.mk
include tools/equiv.mk
include tools/gate.mk
include tools/gate_lbist.mk
include tools/gate_errlog.mk
include tools/pnr.mk
include tools/pnr_errlog.mk
include formal/formal.mk
include formal/lbist_formal.mk
include formal/errlog.mk
include dv/coverage/lbist.mk
include dv/coverage/coverage.mk
include dv/equiv/reg_port.mk

# The error logger's lint, elaboration, suites and CI targets, then its
# coverage, which reads the same suite lines
include dv/errlog.mk
include dv/coverage/errlog.mk

VERILATOR_LINT := verilator --lint-only -Wall -Irtl rtl/bgw_lint.vlt
SLANG_LINT     := slang -Irtl --error-limit=50

.PHONY: all ci lint lint-sync test regress elab mutants pnr clean

all: lint test elab

# One phase of make ci: its targets in one make with one job count, stopped
# and failed when it runs past its limit
# $(call ci_phase,name,limit in seconds,targets)
ci_phase = start=$$(date +%s); \
  timeout -k 60 $(2) $(MAKE) --no-print-directory -k -j$(JOBS) $(3); phase=$$?; \
  echo "ci: $(1) took $$(( $$(date +%s) - start )) s on $(JOBS) cores, limit $(2) s"; \
  if [ $$phase -eq 124 ] || [ $$phase -eq 137 ]; then \
    echo "ci: FAILED: $(1) ran past its limit of $(2) s and was stopped"; fi; \
  [ $$phase -eq 0 ]

# Everything continuous integration runs, in two phases: the proofs, lint,
# elaboration and the model checks, then the simulations, mutants and
# coverage (dv/ci_suites.mk). With -k every recipe runs to its end, so every
# failure is reported and still fails ci.
ci:
	@status=0; \
	$(call ci_phase,checks,$(CI_LIMIT_CHECKS),$(CI_CHECKS)) || status=1; \
	$(call ci_phase,simulations,$(CI_LIMIT_SIMULATIONS),$(CI_SIMULATIONS)) || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Lint of each shipped file list
# -----------------------------------------------------------------------------
lint: lint-sync
	$(VERILATOR_LINT) -F $(RTL_F) --top-module bgw_top
	$(VERILATOR_LINT) -F $(COLLAR_F) --top-module bgw_collar
	$(VERILATOR_LINT) -F $(COLLAR_F) --top-module bgw_collar \
	  -GWords=2048 -GBits=72 -GDepth=3 -GReadLat=2 -GReadLatMax=2
	$(VERILATOR_LINT) -F $(RTL_F) --top-module bgw_collect -GRs=2 -GCs=2
	$(VERILATOR_LINT) -F $(RTL_F) --top-module bgw_analyze -GRs=2 -GCs=2
	$(SLANG_LINT) -F $(RTL_F) --top bgw_top
	$(SLANG_LINT) -F $(COLLAR_F) --top bgw_collar
	$(SLANG_LINT) -F $(RTL_F) --top bgw_collect -G Rs=2 -G Cs=2
	$(SLANG_LINT) -F $(RTL_F) --top bgw_analyze -G Rs=2 -G Cs=2
	$(VERILATOR_LINT) -F $(LBIST_F) --top-module bgw_lbist_top
	$(SLANG_LINT) -F $(LBIST_F) --top bgw_lbist_top

# -----------------------------------------------------------------------------
# Synchronizer wrappers of each shipped top
# -----------------------------------------------------------------------------
SYNC_CHECK_DIR = $(BUILD)/sync_check

# Any failed selection in the script fails Yosys, and a log without the count
# of first stages fails the recipe
# $(call sync_check,top,file list)
define sync_check
	@mkdir -p $(SYNC_CHECK_DIR)
	yosys -q -l $(SYNC_CHECK_DIR)/$(1).log -p "read_slang --keep-hierarchy -D SYNTHESIS -Irtl \
	  -F $(2) --top $(1); script rtl/bgw_sync_check.ys"
	@count=$$(sed -n 's/^\([0-9]*\) objects\.$$/\1/p' $(SYNC_CHECK_DIR)/$(1).log); \
	  test -n "$$count" || { echo "sync check: $(1): no count in $(SYNC_CHECK_DIR)/$(1).log"; exit 1; }; \
	  echo "sync check: $(1): $$count first stages checked"
endef

lint-sync:
	$(call sync_check,bgw_top,$(RTL_F))
	$(call sync_check,bgw_collar,$(COLLAR_F))
	$(call sync_check,bgw_lbist_top,$(LBIST_F))
	$(call sync_check,bgw_errlog_top,$(ERRLOG_F))

# -----------------------------------------------------------------------------
# Tests: one cocotb suite a line, each in its own build folder
# suite name | toplevel | test modules | extra sources and parameters | test filter
# -----------------------------------------------------------------------------
SUITES :=

define suite
SUITES += $(1)
BISR_SUITES += $(1)
.PHONY: test-$(1)
test-$(1):
	$$(call sim_cocotb,$(BUILD)/$(1),$(2),$(3),$(RTL_FILES) $(call cover_files,$(4)) $(4),$(SEED),$(5))
	@$(PYTHON) dv/check_results.py $(BUILD)/$(1)/results.xml
$$(eval $$(call cov_suite,$(1),$(2),$(3),$(4),$(5)))
endef

include dv/suites.mk

# Logic test subsystem suite: same columns, built from its own file list
define lbist_suite
SUITES += $(1)
.PHONY: test-$(1)
test-$(1):
	$$(call sim_cocotb,$(BUILD)/$(1),$(2),$(3),$(LBIST_FILES) $(4),$(SEED),$(5))
	@$(PYTHON) dv/check_results.py $(BUILD)/$(1)/results.xml
$$(eval $$(call lbist_cov_suite,$(1),$(2),$(3),$(subst $$,$$$$,$(4)),$(subst $$,$$$$,$(5))))
endef

START_PART_tb_lbist := bgw_lbist_top

# Logic test subsystem suites, one file for each part of its test plan
$(foreach f,$(sort $(wildcard dv/suites_lbist_*.mk)),$(eval include $(f)))

# CI's share of the suites and the phases of make ci
include dv/ci_suites.mk

# The suites of CI, or every suite of every top, in parallel, one simulator
# process each
test:
	@rm -f $(CI_RESULTS)
	-@$(MAKE) --no-print-directory -k $(par_jobs) $(CI_TEST_TARGETS)
	@echo "summary of the $(words $(CI_TEST_TARGETS)) suites of CI:"
	@$(PYTHON) dv/check_results.py $(CI_RESULTS)

# Every suite of every top, the longest first as the suite files list them
REGRESS_SUITES = $(SUITES) $(filter-out $(SUITES),$(ERRLOG_SUITES))

regress:
	@rm -f $(foreach s,$(REGRESS_SUITES),$(BUILD)/$(s)/results.xml)
	-@$(MAKE) --no-print-directory -k $(par_jobs) $(addprefix test-,$(REGRESS_SUITES))
	@echo "summary of $(words $(REGRESS_SUITES)) suites:"
	@$(PYTHON) dv/check_results.py $(foreach s,$(REGRESS_SUITES),$(BUILD)/$(s)/results.xml)

# -----------------------------------------------------------------------------
# Self-checks of the reference models
# -----------------------------------------------------------------------------
.PHONY: model-check

# Self-checks of the reference models, and the committed phase-shifter table
# must be the generator's
model-check:
	$(PYTHON) dv/model/run_model.py
	$(PYTHON) dv/model/lbist_model.py check
	$(PYTHON) dv/model/errlog_model.py check
	$(PYTHON) rtl/gen/bgw_lb_pshift_gen.py --check --sv rtl/bgw_lb_pshift_pkg.sv \
	  --rst doc/lbist/phase_shifter.rst

# -----------------------------------------------------------------------------
# Elaboration by the synthesis reader
# -----------------------------------------------------------------------------
elab:
	$(call elab_check,bgw_top,$(RTL_F))
	$(call elab_check,bgw_collar,$(COLLAR_F))
	$(call elab_check_gated,bgw_lbist_top,$(LBIST_F),bgw_clk_gate)

# -----------------------------------------------------------------------------
# Mutants of the units whose own tests pass
# -----------------------------------------------------------------------------
MUTANT_UNITS       ?= march collar collect analyze regs repair tap
MUTANT_UNITS_LBIST ?= lb_regs lb_seq lb_occ lb_decomp lb_compact

# Wall-clock limit of one row. A row runs one short test, so a row that
# reaches it has hung, and it fails the target.
MUTANT_LIMIT ?= 900

# Rows of the enabled units, one make target each, so that the rows share the
# job slots of the make that runs them
mutant_rows = $(shell awk -F'\t' 'NR > 1 && index(" $(2) ", " " $$2 " ") { print $$1 }' $(1))
MUTANT_ROWS       := $(call mutant_rows,dv/mutants/mutants.tsv,$(MUTANT_UNITS))
MUTANT_ROWS_LBIST := $(call mutant_rows,dv/mutants/mutants_lbist.tsv,$(MUTANT_UNITS_LBIST))

.PHONY: mutants-bisr mutants-lbist

# The two tables run side by side, and either failing fails the target
mutants: mutants-bisr mutants-lbist

mutants-bisr:
	-@$(MAKE) --no-print-directory -k $(par_jobs) $(addprefix mutant-bisr-,$(MUTANT_ROWS))
	@$(PYTHON) dv/mutants/mutants.py summary --units $(MUTANT_UNITS)

mutants-lbist:
	-@$(MAKE) --no-print-directory -k $(par_jobs) $(addprefix mutant-lbist-,$(MUTANT_ROWS_LBIST))
	@$(PYTHON) dv/mutants/mutants.py --table lbist summary --units $(MUTANT_UNITS_LBIST)

mutant-bisr-%:
	@$(PYTHON) dv/mutants/mutants.py run --jobs 1 --limit $(MUTANT_LIMIT) --units $(MUTANT_UNITS) --only $*

mutant-lbist-%:
	@$(PYTHON) dv/mutants/mutants.py --table lbist run --jobs 1 --limit $(MUTANT_LIMIT) \
	  --units $(MUTANT_UNITS_LBIST) --only $*

# -----------------------------------------------------------------------------
# Gate level: the synthesized controller on the slice, the data collar alone
# -----------------------------------------------------------------------------
GATE_TOP_NETLIST    ?= $(BUILD)/synth/bgw_top.v
GATE_COLLAR_NETLIST ?= $(BUILD)/synth/bgw_collar_data.v
GATE_COLLAR_PARAMS  ?= -GGroup=0 -GDepth=3 -GReadLat=1 -GReadLatMax=2
GATE_SLICE := $(RTL_DIR)/bgw_pkg.sv $(CURDIR)/dv/tb/fakeram_256x128.sv $(SLICE_TB)

.PHONY: gate gate-top gate-march gate-collar

gate: gate-top gate-march gate-collar gate-lbist

gate-top:
	@test -f $(GATE_TOP_NETLIST) || (echo "no $(GATE_TOP_NETLIST), run make synth-top"; exit 1)
	$(call sim_gate,$(BUILD)/gate_top,tb_slice,test_gate, \
	  -DBGW_GATE_NETLIST $(GATE_SLICE) $(abspath $(GATE_TOP_NETLIST)) -GDepth=3,$(SEED),)
	@$(PYTHON) dv/check_results.py $(BUILD)/gate_top/results.xml

# March C- with soft repair and retest, checked against the model after the run
gate-march:
	@test -f $(GATE_TOP_NETLIST) || (echo "no $(GATE_TOP_NETLIST), run make synth-top"; exit 1)
	@mkdir -p $(BUILD)/gate_march
	@rm -f $(BUILD)/gate_march/gate.log $(BUILD)/gate_march/results.xml
	$(PYTHON) dv/tests/gate_march.py script $(BUILD)/gate_march/gate.script
	$(call sim_gate_plain,$(BUILD)/gate_march,tb_gate, \
	  -DBGW_GATE_NETLIST $(GATE_SLICE) $(CURDIR)/dv/tb/tb_gate.sv $(abspath $(GATE_TOP_NETLIST)) \
	  -GDepth=3)
	$(PYTHON) dv/tests/gate_march.py check $(BUILD)/gate_march
	@$(PYTHON) dv/check_results.py $(BUILD)/gate_march/results.xml

# The harness's parameters must be those of the netlist's synthesis
gate-collar:
	@test -f $(GATE_COLLAR_NETLIST) || (echo "no $(GATE_COLLAR_NETLIST), run make synth-collar"; exit 1)
	$(call sim_gate,$(BUILD)/gate_collar,tb_collar_unit,unit.test_collar_unit, \
	  $(RTL_DIR)/bgw_pkg.sv $(abspath $(GATE_COLLAR_NETLIST)) $(CURDIR)/dv/tb/tb_collar_unit.sv \
	  -DBGW_GATE $(GATE_COLLAR_PARAMS),$(SEED),)
	@$(PYTHON) dv/check_results.py $(BUILD)/gate_collar/results.xml

# -----------------------------------------------------------------------------
# Layout of every unit, one at a time, and the result table (outside CI)
# -----------------------------------------------------------------------------
pnr:
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || echo "pnr-$$unit failed"; \
	done
	$(PYTHON) pnr/table.py $(PNR_DIR) $(PNR_UNITS)

# -----------------------------------------------------------------------------
# Equivalence proof of mutant M26 with the repair unit, outside CI
# -----------------------------------------------------------------------------
.PHONY: prove-m26

prove-m26:
	rm -rf $(BUILD)/m26
	mkdir -p $(BUILD)/m26
	cp -r rtl $(BUILD)/m26/gold
	$(PYTHON) dv/mutants/mutants.py apply M26 $(BUILD)/m26/gate
	cd $(BUILD)/m26 && TMPDIR=/tmp eqy -f -j 2 $(CURDIR)/dv/mutants/m26.eqy

# -----------------------------------------------------------------------------
# Equivalence proofs of the logic test subsystem's surviving mutants
# -----------------------------------------------------------------------------
LBIST_MUTANT_PROOFS := M19 M22 M23

.PHONY: prove-lbist-mutants $(addprefix prove-lbist-,$(LBIST_MUTANT_PROOFS))

prove-lbist-mutants: $(addprefix prove-lbist-,$(LBIST_MUTANT_PROOFS))

$(addprefix prove-lbist-,$(LBIST_MUTANT_PROOFS)): prove-lbist-%:
	rm -rf $(BUILD)/lbist_$*
	mkdir -p $(BUILD)/lbist_$*
	cp -r rtl $(BUILD)/lbist_$*/gold
	$(PYTHON) dv/mutants/mutants.py --table lbist apply $* $(BUILD)/lbist_$*/gate
	cd $(BUILD)/lbist_$* && TMPDIR=/tmp eqy -f -j 2 $(CURDIR)/dv/mutants/lbist_$*.eqy

clean:
	rm -rf $(BUILD)
