# =============================================================================
# formal/lbist_formal.mk
# Formal proofs of the logic test sequencer and clock controller
# =============================================================================

BUILD           ?= build
FORMAL_BUILD    ?= $(BUILD)/formal
LBIST_FORMAL_MK := $(firstword $(MAKEFILE_LIST))

# proof name | sby file | task
LBIST_FORMAL_RUNS := \
  lb_seq_prove:lb_seq:prove \
  lb_seq_cover:lb_seq:cover \
  lb_occ_prove:lb_occ:prove \
  lb_occ_cover:lb_occ:cover

LBIST_FORMAL_NAMES := $(foreach r,$(LBIST_FORMAL_RUNS),$(word 1,$(subst :, ,$(r))))

.PHONY: formal-lbist $(addprefix formal-,$(LBIST_FORMAL_NAMES))

# Every run is attempted, several at once, and any failed, undecided or
# timed-out one fails the target
formal-lbist:
	@$(MAKE) --no-print-directory -f $(LBIST_FORMAL_MK) -k $(par_jobs) \
	  $(addprefix formal-,$(LBIST_FORMAL_NAMES))

# The clock controller's proof keeps going past a failed assertion, so its
# log counts the proved, disproved and undecided ones
define lbist_formal_run
formal-$(1):
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$(1)
	@echo "formal: $(1)"
	@sby -f formal/$(2).sby -d $(FORMAL_BUILD)/$(1) $(3) > $(FORMAL_BUILD)/$(1).log 2>&1; \
	  status=$$$$(cat $(FORMAL_BUILD)/$(1)/status 2>/dev/null || echo ERROR); \
	  echo "formal: $(1) $$$$status"; \
	  grep -h "summary: \|failed assertion\|Properties: " $(FORMAL_BUILD)/$(1).log | \
	    sed 's/^.*summary: */  /; s/^.*engine_[0-9]*: *Properties: */  properties: /'; \
	  case "$$$$status" in PASS*) exit 0 ;; *) exit 1 ;; esac
endef

$(foreach r,$(LBIST_FORMAL_RUNS),$(eval $(call lbist_formal_run,$(word 1,$(subst :, ,$(r))),$(word 2,$(subst :, ,$(r))),$(word 3,$(subst :, ,$(r))))))
