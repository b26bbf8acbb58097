# =============================================================================
# formal/formal.mk
# Formal proofs of the March order and signature soundness
# =============================================================================

FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_TOP   := $(firstword $(MAKEFILE_LIST))

# proof name | sby file | task
FORMAL_RUNS := \
  march_order_prove:march_order:prove \
  march_order_cover:march_order:cover \
  collect_prove:collect:prove \
  collect_cover:collect:cover \
  analyze_prove:analyze:prove \
  analyze_cover:analyze:cover \
  signature_prove:signature:prove \
  signature_cover:signature:cover

FORMAL_NAMES := $(foreach r,$(FORMAL_RUNS),$(word 1,$(subst :, ,$(r))))

.PHONY: formal $(addprefix formal-,$(FORMAL_NAMES))

# Every run is attempted, several at once, and any failed, undecided or
# timed-out one fails the target
formal:
	@$(MAKE) --no-print-directory -f $(FORMAL_TOP) -k $(par_jobs) \
	  $(addprefix formal-,$(FORMAL_NAMES))

define formal_run
formal-$(1):
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$(1)
	@echo "formal: $(1)"
	@sby -f formal/$(2).sby -d $(FORMAL_BUILD)/$(1) $(3) > $(FORMAL_BUILD)/$(1).log 2>&1; \
	  status=$$$$(cat $(FORMAL_BUILD)/$(1)/status 2>/dev/null || echo ERROR); \
	  echo "formal: $(1) $$$$status"; \
	  grep -h "summary: \|failed assertion" $(FORMAL_BUILD)/$(1).log | sed 's/^.*summary: */  /'; \
	  case "$$$$status" in PASS*) exit 0 ;; *) exit 1 ;; esac
endef

$(foreach r,$(FORMAL_RUNS),$(eval $(call formal_run,$(word 1,$(subst :, ,$(r))),$(word 2,$(subst :, ,$(r))),$(word 3,$(subst :, ,$(r))))))
