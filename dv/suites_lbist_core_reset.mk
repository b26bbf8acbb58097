# =============================================================================
# dv/suites_lbist_core_reset.mk
# Core resets at random sub-cycle offsets against the edge monitor
# =============================================================================

CORE_RESET_TB := $(CURDIR)/dv/tb/bgw_lb_slice_model.sv $(CURDIR)/dv/tb/bgw_lb_clock_monitor.sv \
                 $(CURDIR)/dv/tb/tb_lbist.sv -GMaxLen=16

$(eval $(call lbist_suite,lbist_core_reset_run,tb_lbist,test_lbist_core_reset,$(CORE_RESET_TB),\.core_reset_random_in_run$$))
$(eval $(call lbist_suite,lbist_core_reset_tester,tb_lbist,test_lbist_core_reset,$(CORE_RESET_TB),\.core_reset_random_in_(shift|burst)$$))
