# =============================================================================
# dv/suites_errlog_hunt.mk
# Error logger suite of limits, meetings and resets
# =============================================================================

# Read before the top-level suites, so the harness is named here
ERRLOG_HUNT_TB := $(CURDIR)/dv/tb/tb_errlog.sv $(CURDIR)/dv/tb/bgw_el_props.sv

$(eval $(call errlog_suite,errlog_hunt,tb_errlog,test_errlog_hunt,$(ERRLOG_HUNT_TB),))
