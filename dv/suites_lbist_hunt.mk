# =============================================================================
# dv/suites_lbist_hunt.mk
# Logic test corner suite on the logic test harness
# =============================================================================

LBIST_HUNT := $(CURDIR)/dv/tb/bgw_lb_slice_model.sv $(CURDIR)/dv/tb/bgw_lb_clock_monitor.sv \
              $(CURDIR)/dv/tb/tb_lbist.sv -GMaxLen=16

$(eval $(call lbist_suite,lbist_hunt,tb_lbist,test_lbist_hunt,$(LBIST_HUNT),))
