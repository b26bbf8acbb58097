# =============================================================================
# dv/suites_lbist_regs.mk
# Register file unit suite of the logic test subsystem
# =============================================================================

START_PART_tb_lb_regs_unit := bgw_lb_regs

$(eval $(call lbist_suite,lb_regs_unit,tb_lb_regs_unit,unit.test_lb_regs_unit,$(CURDIR)/dv/tb/tb_lb_regs_unit.sv,))
