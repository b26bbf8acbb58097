# =============================================================================
# dv/suites_lbist_gaps.mk
# Cases that the specification left undecided, each against its decision
# =============================================================================

GAPS_TB := $(CURDIR)/dv/tb/bgw_lb_slice_model.sv $(CURDIR)/dv/tb/bgw_lb_clock_monitor.sv \
           $(CURDIR)/dv/tb/tb_lbist.sv -GMaxLen=16

$(eval $(call lbist_suite,lbist_gaps,tb_lbist,test_lbist_gaps,$(GAPS_TB),))
