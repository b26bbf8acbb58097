# =============================================================================
# dv/suites_errlog_top.mk
# Error logger suites at the top
# =============================================================================

START_PART_tb_errlog := bgw_errlog_top

ERRLOG_TB := $(CURDIR)/dv/tb/tb_errlog.sv $(CURDIR)/dv/tb/bgw_el_props.sv

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
$(eval $(call errlog_suite,errlog_top,tb_errlog,test_errlog_top,$(ERRLOG_TB),))
$(eval $(call errlog_suite,errlog_review,tb_errlog,test_errlog_review,$(ERRLOG_TB),))
$(eval $(call errlog_suite,errlog_corner,tb_errlog,test_errlog_corner,$(ERRLOG_TB),))
$(eval $(call errlog_suite,errlog_reset,tb_errlog,test_errlog_reset,$(ERRLOG_TB),))
$(eval $(call errlog_suite,errlog_random,tb_errlog,test_errlog_random,$(ERRLOG_TB),))
$(eval $(call errlog_suite,errlog_sat,tb_errlog,test_errlog_sat,$(ERRLOG_TB) -GCounterW=8 +counter_w=8,))

# -----------------------------------------------------------------------------
# Long runs, outside continuous integration
# -----------------------------------------------------------------------------
$(eval $(call errlog_suite,errlog_long,tb_errlog,test_errlog_long,$(ERRLOG_TB),))
ERRLOG_SUITES := $(filter-out errlog_long,$(ERRLOG_SUITES))

.PHONY: regress
regress: test-errlog_long
