# =============================================================================
# dv/suites_lbist_seq.mk
# Sequencer unit suites of the logic test subsystem
# =============================================================================

START_PART_tb_lb_seq_unit := bgw_lb_seq

# The cycle-count test runs a million cycles, so it has a suite of its own
# that runs beside the per-edge tests
SEQ_CARRY := cycle_count_carry

$(eval $(call lbist_suite,lb_seq_unit,tb_lb_seq_unit,unit.test_lb_seq_unit,$(CURDIR)/dv/tb/tb_lb_seq_unit.sv,^(?!.*$(SEQ_CARRY))))
$(eval $(call lbist_suite,lb_seq_carry,tb_lb_seq_unit,unit.test_lb_seq_unit,$(CURDIR)/dv/tb/tb_lb_seq_unit.sv,$(SEQ_CARRY)))
