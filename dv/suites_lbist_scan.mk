# =============================================================================
# suites_lbist_scan.mk
# Unit suite of the scan-clock data paths
# =============================================================================

START_PART_tb_lb_scan_unit := bgw_lb_decomp bgw_lb_compact

$(eval $(call lbist_suite,lb_scan_unit,tb_lb_scan_unit,unit.test_lb_scan_unit,$(CURDIR)/dv/tb/tb_lb_scan_unit.sv,))
