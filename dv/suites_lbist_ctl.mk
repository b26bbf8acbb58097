# =============================================================================
# dv/suites_lbist_ctl.mk
# Register, error, abort and reset suites of the logic test harness
# =============================================================================

LBIST_CTL := $(CURDIR)/dv/tb/bgw_lb_slice_model.sv $(CURDIR)/dv/tb/bgw_lb_clock_monitor.sv \
             $(CURDIR)/dv/tb/tb_lbist.sv -GMaxLen=16

# -----------------------------------------------------------------------------
# Test groups, split so that each suite runs in a few minutes
# -----------------------------------------------------------------------------
CTL_ERRORS := \.(reset_values|field_bits|start_outside_lbist_mode|start_in_tester_mode|start_field_ranges|apb_tester_mode_refused|read_only_writes|unmapped_offsets|partial_strobes|bad_command_codes|abort_while_idle)$$
CTL_BUSY   := \.(boot_run_refusals|busy_writes_refused|busy_tap_writes_refused|quiesce_timeout|signature_mismatch|status_phase_walk)$$
CTL_IRQ    := \.(irq_clear_and_enable|irq_event_and_clear|irq_enable_masking)$$
CTL_PORTS  := \.(apb_tap_same_register|apb_tap_different_registers|apb_tap_interleaved_reads)$$
CTL_ABORT  := \.(abort_each_phase|abort_at_acknowledge|abort_in_compare)$$
CTL_CORE   := \.(core_reset_each_phase|tap_access_across_core_reset)$$
CTL_SLICE  := \.(slice_reset_each_phase|slice_reset_functional_mode|tap_reset_mid_run)$$

# -----------------------------------------------------------------------------
# Suites
# -----------------------------------------------------------------------------
$(eval $(call lbist_suite,lbist_ctl_errors,tb_lbist,test_lbist_ctl,$(LBIST_CTL),$(CTL_ERRORS)))
$(eval $(call lbist_suite,lbist_ctl_busy,tb_lbist,test_lbist_ctl,$(LBIST_CTL),$(CTL_BUSY)))
$(eval $(call lbist_suite,lbist_ctl_irq,tb_lbist,test_lbist_ctl,$(LBIST_CTL),$(CTL_IRQ)))
$(eval $(call lbist_suite,lbist_ctl_ports,tb_lbist,test_lbist_ctl,$(LBIST_CTL),$(CTL_PORTS)))
$(eval $(call lbist_suite,lbist_ctl_abort,tb_lbist,test_lbist_ctl_reset,$(LBIST_CTL),$(CTL_ABORT)))
$(eval $(call lbist_suite,lbist_ctl_core_reset,tb_lbist,test_lbist_ctl_reset,$(LBIST_CTL),$(CTL_CORE)))
$(eval $(call lbist_suite,lbist_ctl_slice_reset,tb_lbist,test_lbist_ctl_reset,$(LBIST_CTL),$(CTL_SLICE)))
