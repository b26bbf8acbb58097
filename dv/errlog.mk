# =============================================================================
# dv/errlog.mk
# Lint, elaboration and tests of the error logger
# =============================================================================

ERRLOG_F     := rtl/bgw_errlog.f
ERRLOG_FILES := $(addprefix $(RTL_DIR)/,$(shell cat $(ERRLOG_F)))

.PHONY: lint-errlog elab-errlog test-errlog

lint-errlog:
	$(VERILATOR_LINT) -F $(ERRLOG_F) --top-module bgw_errlog_top
	$(VERILATOR_LINT) -F $(ERRLOG_F) --top-module bgw_errlog_top -GCounterW=8
	$(SLANG_LINT) -F $(ERRLOG_F) --top bgw_errlog_top

elab-errlog:
	$(call elab_check,bgw_errlog_top,$(ERRLOG_F))

# -----------------------------------------------------------------------------
# Suites: name | toplevel | test modules | extra sources and parameters | filter
# -----------------------------------------------------------------------------
ERRLOG_SUITES :=

define errlog_suite
ERRLOG_SUITES += $(1)
.PHONY: test-$(1)
test-$(1):
	$$(call sim_cocotb,$(BUILD)/$(1),$(2),$(3),$(ERRLOG_FILES) $(4),$(SEED),$(5))
	@$(PYTHON) dv/check_results.py $(BUILD)/$(1)/results.xml
endef

$(foreach f,$(sort $(wildcard dv/suites_errlog_*.mk)),$(eval include $(f)))

test-errlog:
	@rm -f $(foreach s,$(ERRLOG_SUITES),$(BUILD)/$(s)/results.xml)
	-@$(MAKE) --no-print-directory -k $(par_jobs) $(addprefix test-,$(ERRLOG_SUITES))
	@echo "summary of $(words $(ERRLOG_SUITES)) error logger suites:"
	@$(PYTHON) dv/check_results.py $(foreach s,$(ERRLOG_SUITES),$(BUILD)/$(s)/results.xml)

# -----------------------------------------------------------------------------
# Shares of make ci
# -----------------------------------------------------------------------------
# Lint, elaboration and the proofs join the checks phase, the suites, mutants
# and coverage the simulations phase. Every suite but the long runs of
# make regress is in CI.
ERRLOG_CI_CHECKS  = lint-errlog elab-errlog $(ERRLOG_FORMAL_TARGETS)
ERRLOG_CI_TARGETS = test-errlog $(ERRLOG_MUTANT_TARGETS) $(ERRLOG_COV_TARGETS)
