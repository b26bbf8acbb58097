# =============================================================================
# dv/suites_lbist_formal.mk
# Logic test proof properties under random traffic
# =============================================================================

START_PART_bgw_lb_seq_check := bgw_lb_seq
START_PART_bgw_lb_occ_check := bgw_lb_occ

$(eval $(call lbist_suite,formal_lb_seq,bgw_lb_seq_check,unit.test_lb_formal_props,$(CURDIR)/formal/bgw_lb_seq_check.sv,))
$(eval $(call lbist_suite,formal_lb_occ,bgw_lb_occ_check,unit.test_lb_formal_props,$(CURDIR)/formal/bgw_lb_occ_check.sv,))
