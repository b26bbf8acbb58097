# =============================================================================
# dv/suites_lbist_cov.mk
# Reset suites added where coverage found gaps
# =============================================================================

LBIST_COV_TB := $(CURDIR)/dv/tb/bgw_lb_slice_model.sv $(CURDIR)/dv/tb/bgw_lb_clock_monitor.sv \
                $(CURDIR)/dv/tb/tb_lbist.sv -GMaxLen=16

$(eval $(call lbist_suite,lbist_cov_resets,tb_lbist,test_lbist_cov_resets,$(LBIST_COV_TB),))

# Clock controller alone, with its own random start state
START_PART_tb_lb_occ_unit ?= bgw_lb_occ

$(eval $(call lbist_suite,lbist_cov_occ,tb_lb_occ_unit,test_lbist_cov_occ,$(CURDIR)/dv/tb/tb_lb_occ_unit.sv,))
