# =============================================================================
# dv/suites_lbist_run.mk
# LBIST run suites on the logic test harness
# =============================================================================

LBIST_TB  := $(CURDIR)/dv/tb/bgw_lb_slice_model.sv $(CURDIR)/dv/tb/bgw_lb_clock_monitor.sv \
             $(CURDIR)/dv/tb/tb_lbist.sv
LBIST_RUN  := $(LBIST_TB) -GMaxLen=32
LBIST_LONG := $(LBIST_TB) -GMaxLen=1024

# -----------------------------------------------------------------------------
# Boot configuration: chains 40 and 201 capture X and are masked
# -----------------------------------------------------------------------------
BOOT_SEED     := 6840123409351093197
BOOT_MASK     := 3213876088517980551083924184682325205044405987566685182230528
BOOT_MASK_HEX := 0x200000000000000000000000000000000000000010000000000
BOOT_CONFIG   := --max-len 16 --seed $(BOOT_SEED) --patterns 6 --shift-len 16 \
                 --divider 2 --capture 3 --settle 5 --mask $(BOOT_MASK) --x-chains $(BOOT_MASK)

# Expected boot signature from the model, computed only when the suite runs
BOOT_EXPECT = $(shell $(PYTHON) dv/model/lbist_model.py signature --decimal $(BOOT_CONFIG))

LBIST_BOOT := $(LBIST_TB) -GMaxLen=16 -GBootSeed=$(BOOT_SEED) -GBootPatterns=6 \
  -GBootShiftLen=16 -GBootDivider=2 -GBootCapture=3 -GBootSettle=5 -GBootTimeout=300 \
  -GBootMask=$(BOOT_MASK) +boot_seed=$(BOOT_SEED) +boot_patterns=6 +boot_shift_len=16 \
  +boot_divider=2 +boot_capture=3 +boot_settle=5 +boot_timeout=300 \
  +boot_mask=$(BOOT_MASK_HEX) +boot_x_chains=$(BOOT_MASK_HEX)

# -----------------------------------------------------------------------------
# Suites, split so that each runs in a few minutes
# -----------------------------------------------------------------------------
RUN_GOOD    := \.(good_slice_seeds|first_run_after_reset|dividers|capture_pulses|settle_cycles)$$
RUN_SHIFT   := \.(shift_lengths|interval_signature)$$
RUN_QUIESCE := \.(quiesce_latency_cycles|busy_slice_keeps_clock)$$
RUN_EDGES   := \.(edge_schedule_handshake|second_run_skips_handshake|tap_register_access)$$
RUN_FAULTS  := \.(stuck_at_faults|transition_faults|masked_x_chain)$$
RUN_LONG    := \.long_chains$$

$(eval $(call lbist_suite,lbist_run_good,tb_lbist,test_lbist_run,$(LBIST_RUN),$(RUN_GOOD)))
$(eval $(call lbist_suite,lbist_run_shift,tb_lbist,test_lbist_run,$(LBIST_RUN),$(RUN_SHIFT)))
$(eval $(call lbist_suite,lbist_run_quiesce,tb_lbist,test_lbist_run,$(LBIST_RUN),$(RUN_QUIESCE)))
$(eval $(call lbist_suite,lbist_run_edges,tb_lbist,test_lbist_run,$(LBIST_RUN),$(RUN_EDGES)))
$(eval $(call lbist_suite,lbist_run_faults,tb_lbist,test_lbist_run,$(LBIST_RUN),$(RUN_FAULTS)))
$(eval $(call lbist_suite,lbist_run_long,tb_lbist,test_lbist_run,$(LBIST_LONG),$(RUN_LONG)))
$(eval $(call lbist_suite,lbist_run_boot,tb_lbist,test_lbist_run,$(LBIST_BOOT) -GBootExpect=$$(BOOT_EXPECT),\.boot_run_twice$$))
