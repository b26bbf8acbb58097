# =============================================================================
# dv/suites_errlog_cov.mk
# Error logger suites added where coverage found gaps
# =============================================================================

# This file is read before the top-level suites, so it names the harness itself
ERRLOG_COV_TB := $(CURDIR)/dv/tb/tb_errlog.sv $(CURDIR)/dv/tb/bgw_el_props.sv

$(eval $(call errlog_suite,errlog_cov,tb_errlog,test_errlog_cov,$(ERRLOG_COV_TB),inject_write_while_busy|transfer_due_at_warm_entry|time_high_from_snapshot))
$(eval $(call errlog_suite,errlog_cov_sat,tb_errlog,test_errlog_cov,$(ERRLOG_COV_TB) -GCounterW=8 +counter_w=8,counter_high_from_snapshot))
