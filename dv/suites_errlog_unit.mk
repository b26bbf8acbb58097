# =============================================================================
# dv/suites_errlog_unit.mk
# Unit suites of the error logger
# =============================================================================

START_PART_tb_el_track_unit := bgw_el_track

$(eval $(call errlog_suite,el_track_unit,tb_el_track_unit,unit.test_el_track,$(CURDIR)/dv/tb/tb_el_track_unit.sv,))

# The random tests again at the entry count of the formal proofs
$(eval $(call errlog_suite,el_track_unit4,tb_el_track_unit,unit.test_el_track,$(CURDIR)/dv/tb/tb_el_track_unit.sv -GNumEntries=4 +track_entries=4,random_))
