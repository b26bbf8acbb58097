# =============================================================================
# formal/errlog.mk
# Formal proofs of the error logger units
# =============================================================================

BUILD                ?= build
ERRLOG_FORMAL_BUILD  ?= $(BUILD)/formal_errlog
ERRLOG_FORMAL_MK     := $(firstword $(MAKEFILE_LIST))
FORMAL_JOBS          ?= 4

# proof name | sby file | task
ERRLOG_FORMAL_RUNS := \
  errlog_ingress_prove:errlog_ingress:prove \
  errlog_ingress_cover:errlog_ingress:cover \
  errlog_track_prove:errlog_track:prove \
  errlog_track_cover:errlog_track:cover \
  errlog_retire_prove:errlog_retire:prove \
  errlog_retire_cover:errlog_retire:cover

ERRLOG_FORMAL_NAMES   := $(foreach r,$(ERRLOG_FORMAL_RUNS),$(word 1,$(subst :, ,$(r))))
ERRLOG_FORMAL_TARGETS := $(addprefix formal-,$(ERRLOG_FORMAL_NAMES))

.PHONY: formal-errlog $(ERRLOG_FORMAL_TARGETS)

# Every run is attempted, and any run not decided as passed fails the target
formal-errlog:
	@$(MAKE) --no-print-directory -f $(ERRLOG_FORMAL_MK) -k -j$(FORMAL_JOBS) \
	  $(ERRLOG_FORMAL_TARGETS)

define errlog_formal_run
formal-$(1):
	@mkdir -p $(ERRLOG_FORMAL_BUILD)
	@rm -rf $(ERRLOG_FORMAL_BUILD)/$(1)
	@echo "formal: $(1)"
	@sby -f formal/$(2).sby -d $(ERRLOG_FORMAL_BUILD)/$(1) $(3) > $(ERRLOG_FORMAL_BUILD)/$(1).log 2>&1; \
	  status=$$$$(cat $(ERRLOG_FORMAL_BUILD)/$(1)/status 2>/dev/null || echo ERROR); \
	  echo "formal: $(1) $$$$status"; \
	  grep -h "summary: \|failed assertion" $(ERRLOG_FORMAL_BUILD)/$(1).log | sed 's/^.*summary: */  /'; \
	  case "$$$$status" in PASS*) exit 0 ;; *) exit 1 ;; esac
endef

$(foreach r,$(ERRLOG_FORMAL_RUNS),$(eval $(call errlog_formal_run,$(word 1,$(subst :, ,$(r))),$(word 2,$(subst :, ,$(r))),$(word 3,$(subst :, ,$(r))))))
