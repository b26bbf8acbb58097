# =============================================================================
# dv/suites_lbist_occ_edges.mk
# Clock controller edges: core resets at random sub-cycle offsets against the
# edge monitor, and a tester mode entry soon after an exit
# =============================================================================

OCC_EDGES_TB := $(CURDIR)/dv/tb/bgw_lb_slice_model.sv $(CURDIR)/dv/tb/bgw_lb_clock_monitor.sv \
                $(CURDIR)/dv/tb/tb_lbist.sv -GMaxLen=16

$(eval $(call lbist_suite,lbist_core_reset_run,tb_lbist,test_lbist_core_reset,$(OCC_EDGES_TB),\.core_reset_random_in_run$$))
$(eval $(call lbist_suite,lbist_core_reset_tester,tb_lbist,test_lbist_core_reset,$(OCC_EDGES_TB),\.core_reset_random_in_(shift|burst)$$))
$(eval $(call lbist_suite,lbist_mode_entry,tb_lbist,test_lbist_mode_entry,$(OCC_EDGES_TB),))
