# =============================================================================
# dv/suites_errlog_retire_unit.mk
# Retire unit suites of the error logger
# =============================================================================

START_PART_tb_el_retire_unit := bgw_el_retire bgw_el_retire_req

RETIRE_UNIT_TB := $(CURDIR)/dv/tb/tb_el_retire_unit.sv

# The table of four entries fills up; the full table runs the same tests
$(eval $(call errlog_suite,el_retire_unit,tb_el_retire_unit,unit.test_el_retire_unit,$(RETIRE_UNIT_TB) -GNumEntries=4,))
$(eval $(call errlog_suite,el_retire_unit64,tb_el_retire_unit,unit.test_el_retire_unit,$(RETIRE_UNIT_TB),))
