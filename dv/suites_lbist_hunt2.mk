# =============================================================================
# dv/suites_lbist_hunt2.mk
# Tester-mode and datapath corner suite
# =============================================================================

LBIST_HUNT2 := $(CURDIR)/dv/tb/bgw_lb_slice_model.sv $(CURDIR)/dv/tb/bgw_lb_clock_monitor.sv \
               $(CURDIR)/dv/tb/tb_lbist.sv -GMaxLen=16

$(eval $(call lbist_suite,lbist_hunt2,tb_lbist,test_lbist_hunt2,$(LBIST_HUNT2),))
