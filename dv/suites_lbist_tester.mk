# =============================================================================
# suites_lbist_tester.mk
# Tester-mode suites and the encoding rate
# =============================================================================

# -----------------------------------------------------------------------------
# Encoding rate of random compressed patterns
# -----------------------------------------------------------------------------
.PHONY: encode-rate

encode-rate:
	$(PYTHON) dv/tests/encode_rate.py

# -----------------------------------------------------------------------------
# Tester-mode suites on the logic test harness
# -----------------------------------------------------------------------------
TESTER_TB := $(CURDIR)/dv/tb/bgw_lb_slice_model.sv $(CURDIR)/dv/tb/bgw_lb_clock_monitor.sv \
             $(CURDIR)/dv/tb/tb_lbist.sv

TESTER_MODES  := \.(apb_write_of_tester_mode_refused|tester_mode_entry_and_exit|compressed_encoded_patterns|compressed_masked_x_chains)$$
TESTER_FAULTS := \.(stuck_at_faults_at_channels|transition_faults_need_two_pulses|bypass_stream_and_broken_chain)$$
TESTER_RESETS := \.(core_reset_in_mid_shift|tap_reset_in_tester_mode|slice_reset_in_tester_mode)$$

$(eval $(call lbist_suite,lbist_tester_modes,tb_lbist,test_lbist_tester,$(TESTER_TB),$(TESTER_MODES)))
$(eval $(call lbist_suite,lbist_tester_faults,tb_lbist,test_lbist_tester,$(TESTER_TB),$(TESTER_FAULTS)))
$(eval $(call lbist_suite,lbist_tester_resets,tb_lbist,test_lbist_tester,$(TESTER_TB),$(TESTER_RESETS)))

# Encoded patterns on chains of 90 to 100 cells
$(eval $(call lbist_suite,lbist_tester_long,tb_lbist,test_lbist_tester,$(TESTER_TB) -GMaxLen=100,\.compressed_encoded_patterns$$))
