# =============================================================================
# suites_lbist_occ.mk
# Unit suite of the scan clock controller
# =============================================================================

START_PART_tb_lb_occ_unit := bgw_lb_occ

$(eval $(call lbist_suite,lb_occ_unit,tb_lb_occ_unit,unit.test_lb_occ_unit,$(CURDIR)/dv/tb/tb_lb_occ_unit.sv,))
