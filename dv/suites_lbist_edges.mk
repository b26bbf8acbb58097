# =============================================================================
# dv/suites_lbist_edges.mk
# Resets off the clock grid and first starts after reset
# =============================================================================

EDGES_TB   := $(CURDIR)/dv/tb/bgw_lb_slice_model.sv $(CURDIR)/dv/tb/bgw_lb_clock_monitor.sv \
              $(CURDIR)/dv/tb/tb_lbist.sv -GMaxLen=16

# -----------------------------------------------------------------------------
# Small boot configuration, so that a run can start from reset values
# -----------------------------------------------------------------------------
EDGES_BOOT_SEED   := 25481900039
EDGES_BOOT_CONFIG := --max-len 16 --seed $(EDGES_BOOT_SEED) --patterns 2 --shift-len 16 \
                     --divider 2 --capture 3 --settle 4

# Expected boot signature from the model, computed only when the suite runs
EDGES_BOOT_EXPECT = $(shell $(PYTHON) dv/model/lbist_model.py signature --decimal $(EDGES_BOOT_CONFIG))

EDGES_BOOT := $(EDGES_TB) -GBootSeed=$(EDGES_BOOT_SEED) -GBootPatterns=2 -GBootShiftLen=16 \
  -GBootDivider=2 -GBootCapture=3 -GBootSettle=4 -GBootTimeout=64 \
  +boot_seed=$(EDGES_BOOT_SEED) +boot_patterns=2 +boot_shift_len=16 +boot_divider=2 \
  +boot_capture=3 +boot_settle=4 +boot_timeout=64

# -----------------------------------------------------------------------------
# Test groups, split so that the suites run side by side
# -----------------------------------------------------------------------------
EDGES_CORE         := \.(core_reset_off_grid_in_run|core_reset_after_acknowledge)$$
EDGES_TESTER_CORE  := \.(core_reset_in_tester_mode_change|core_reset_before_entry_edge|core_reset_in_capture_burst)$$
EDGES_TESTER_SLICE := \.(slice_reset_in_tester_mode_change|slice_reset_in_capture_burst)$$
EDGES_TESTER_TAP   := \.(tap_reset_in_tester_mode_change|tap_reset_in_capture_burst)$$
EDGES_START        := \.(start_after_slice_reset|start_after_tap_reset)$$
EDGES_SKIP         := \.(slice_reset_at_skip_decision|slice_reset_before_skip_decision)$$
EDGES_BOOT_TESTS   := \.(start_after_core_reset|boot_run_after_core_reset)$$

# -----------------------------------------------------------------------------
# Suites
# -----------------------------------------------------------------------------
$(eval $(call lbist_suite,lbist_edges_core,tb_lbist,test_lbist_edges,$(EDGES_TB),$(EDGES_CORE)))
$(eval $(call lbist_suite,lbist_edges_slice,tb_lbist,test_lbist_edges,$(EDGES_TB),\.slice_reset_off_grid_in_run$$))
$(eval $(call lbist_suite,lbist_edges_tap,tb_lbist,test_lbist_edges,$(EDGES_TB),\.tap_reset_off_grid_in_run$$))
$(eval $(call lbist_suite,lbist_edges_tester_core,tb_lbist,test_lbist_edges,$(EDGES_TB),$(EDGES_TESTER_CORE)))
$(eval $(call lbist_suite,lbist_edges_tester_slice,tb_lbist,test_lbist_edges,$(EDGES_TB),$(EDGES_TESTER_SLICE)))
$(eval $(call lbist_suite,lbist_edges_tester_tap,tb_lbist,test_lbist_edges,$(EDGES_TB),$(EDGES_TESTER_TAP)))
$(eval $(call lbist_suite,lbist_edges_start,tb_lbist,test_lbist_edges,$(EDGES_TB),$(EDGES_START)))
$(eval $(call lbist_suite,lbist_edges_skip,tb_lbist,test_lbist_edges,$(EDGES_TB),$(EDGES_SKIP)))
$(eval $(call lbist_suite,lbist_edges_boot,tb_lbist,test_lbist_edges,$(EDGES_BOOT) -GBootExpect=$$(EDGES_BOOT_EXPECT),$(EDGES_BOOT_TESTS)))
