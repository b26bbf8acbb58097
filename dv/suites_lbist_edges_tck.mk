# =============================================================================
# dv/suites_lbist_edges_tck.mk
# Resets against the tester clock and TCK
# =============================================================================

EDGES_TCK_TB := $(CURDIR)/dv/tb/bgw_lb_slice_model.sv $(CURDIR)/dv/tb/bgw_lb_clock_monitor.sv \
                $(CURDIR)/dv/tb/tb_lbist.sv -GMaxLen=16

# -----------------------------------------------------------------------------
# Test groups, split so that the suites run side by side
# -----------------------------------------------------------------------------
EDGES_TCK_SLICE  := \.(slice_reset_in_compressed_shift|slice_reset_in_bypass_shift)$$
EDGES_TCK_CORE   := \.(core_reset_in_compressed_shift|core_reset_in_bypass_shift)$$
EDGES_TCK_TAP    := \.(tap_reset_in_mode_entry_access|tap_reset_in_start_write)$$
EDGES_TCK_RUN    := \.tap_reset_in_status_read$$
EDGES_TCK_RESULT := \.core_reset_before_tap_result$$

# -----------------------------------------------------------------------------
# Suites
# -----------------------------------------------------------------------------
$(eval $(call lbist_suite,lbist_edges_tck_slice,tb_lbist,test_lbist_edges_tck,$(EDGES_TCK_TB),$(EDGES_TCK_SLICE)))
$(eval $(call lbist_suite,lbist_edges_tck_core,tb_lbist,test_lbist_edges_tck,$(EDGES_TCK_TB),$(EDGES_TCK_CORE)))
$(eval $(call lbist_suite,lbist_edges_tck_tap,tb_lbist,test_lbist_edges_tck,$(EDGES_TCK_TB),$(EDGES_TCK_TAP)))
$(eval $(call lbist_suite,lbist_edges_tck_run,tb_lbist,test_lbist_edges_tck,$(EDGES_TCK_TB),$(EDGES_TCK_RUN)))
$(eval $(call lbist_suite,lbist_edges_tck_result,tb_lbist,test_lbist_edges_tck,$(EDGES_TCK_TB),$(EDGES_TCK_RESULT)))

# -----------------------------------------------------------------------------
# The TAP status word with the synchronizer model of dv/suites.mk
# -----------------------------------------------------------------------------
# $(call lbist_sync_suite,name,toplevel,test modules,sources and parameters,test filter)
define lbist_sync_suite
SUITES += $(1)
.PHONY: test-$(1)
test-$(1):
	$$(call sim_cocotb,$(BUILD)/$(1),$(2),$(3),$(call sync_model_list,$(LBIST_FILES)) $(4),$(SEED),$(5))
	@$(PYTHON) dv/check_results.py $(BUILD)/$(1)/results.xml
endef

EDGES_TCK_STATUS := \.status_word_at_run_end_and_mode_change$$

$(eval $(call lbist_sync_suite,lbist_tap_status,tb_lbist,test_lbist_edges_tck,$(EDGES_TCK_TB) $(SYNC_MODEL_ARGS),$(EDGES_TCK_STATUS)))
