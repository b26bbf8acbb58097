# =============================================================================
# dv/ci_suites.mk
# Tests and phases of make ci
# =============================================================================

# -----------------------------------------------------------------------------
# Unit suites, every one of them in CI
# -----------------------------------------------------------------------------
CI_UNIT_SUITES := \
  analyze repair_unit regs_unit march_unit collar_unit_data collar_unit_tag \
  collar_unit_pad analyze_smoke analyze_smoke_small analyze_cap collect \
  collect_small formal_signature formal_march formal_collect tap_core_unit \
  lb_seq_carry lb_seq_unit lb_regs_unit lb_occ_unit lb_scan_unit formal_lb_seq \
  formal_lb_occ lbist_cov_occ

# -----------------------------------------------------------------------------
# Top-level tests of CI
# -----------------------------------------------------------------------------
# Each feature of the README and each review finding has one short test at
# its top in CI, chosen among the tests that cover it (the review table names
# them). Unit suites cover a feature at the top they belong to where no short
# top-level test does. The rows below give the item, the CI suite and the
# test, and make regress runs every test in the suite of dv/suites.mk or
# dv/suites_lbist_*.mk that holds it.
#
# Item                                      CI suite          Test
# ----------------------------------------  ----------------  ------------------------------------
# Memory BISR
# March engine, back-to-back sessions, DR-6 ci_path_d1        test_back_to_back_data_tag
# Reset, first access after it              ci_path_d1        test_first_access_after_reset
# Core reset at clk_i edges                 ci_core_reset     reset_in_load_strobe
# APB slave and PSLVERR                     ci_path_d1        test_pslverr_cases
# Collars at depth 3, SR-4, abort           ci_review_d3      abort_before_last_op
# SR-5                                      ci_review_d3      reset_between_body_and_kind
# Collection on the slice                   ci_collect_d3     empty_sessions
# Failed chain update in a preparation      ci_sched_d1       broken_chain_alone
# Marker-only session, CYCLES and GROUP     ci_sched_d1       marker_only_after_reset
# ABORT during a retest                     ci_sched_d1       retest_abort_linnet
# Repair image, fuse load, DR-3             ci_repair         test_dr3_reload_and_refusal
# Fuse programming, DR-4                    ci_repair         test_dr4_refused_bits
# SR-1                                      ci_repair         test_unprogrammable_word
# TAP, IDCODE and BYPASS                    ci_tap            test_idcode_bypass_capture
# DR-8                                      ci_tap_reset      test_dr8_core_reset_release
# DR-9                                      ci_tap            test_dr9_window_reads
# SR-2                                      ci_tap_reset      test_done_rule_and_pending_reset
# SR-3                                      ci_tap_reset      test_tap_reset_alone
# TAP status word, one value of the core    tap_status_tb     test_status_word_at_run_end
# DR-1, DR-2, DR-5, analysis                analyze (unit)    search_cap_maps, bank_switch, abort_marker
# DR-7, boot sequence                      regs_unit (unit)  test_boot
# Soft repair with retest                   regs_unit (unit)  test_run_retest
# Logic test subsystem
# LBIST run length, LR-4                    ci_lbist_run      quiesce_latency_cycles
# LFSR and phase shifter                    ci_lbist_run      good_slice_seeds
# Chain mask, MISR, masked X chain          ci_lbist_run      masked_x_chain
# LR-1                                      ci_lbist_run      second_run_skips_handshake
# TAP register port                         ci_lbist_run      tap_register_access
# Boot run, LR-3                            ci_lbist_boot     boot_run_twice
# Errors and PSLVERR                        ci_lbist_ctl      start_outside_lbist_mode
# Interrupt                                 ci_lbist_ctl      irq_event_and_clear
# APB and TAP in the same cycle             ci_lbist_ctl      apb_tap_same_register
# TAP status word and MODE                  lbist_tap_status  status_word_at_run_end_and_mode_change
# Abort                                     ci_lbist_reset    abort_at_acknowledge
# Clock controller, core reset, LR-2        ci_lbist_reset    core_reset_each_phase
# Slice reset                               ci_lbist_reset    slice_reset_each_phase
# Tester modes, entry and exit              ci_lbist_tester   tester_mode_entry_and_exit
# Compressed patterns, LR-6                 ci_lbist_tester   compressed_encoded_patterns
# Bypass and broken chain                   ci_lbist_tester   bypass_stream_and_broken_chain
# LR-5, LR-7                                encode-rate       (CI check)
# LR-8                                      model-check       (CI check)
# Error logger
# Every feature, EL-1 to EL-5               every suite of ERRLOG_SUITES (dv/errlog.mk), the
#                                           findings in errlog_review; only errlog_long is left
#                                           to make regress
#
# Top-level suites whose tests run in CI only through the rows above, and in
# full only under make regress:
#
#   repair_fuse_tb repair_tb repair_err_tb repair_load_tb repair_boot_tb
#   slice_boot slice_d3 slice_d1 tap_tb tap_reset_tb func_d3 func_d1
#   func_d3_repair func_d1_repair abort_d1 abort_d3 collect_top corner_d1
#   corner_d3 review_d3 core_reset_d1 core_reset_d3 sched_d1 sched_d3 and
#   every lbist_* suite on tb_lbist but those of CI_WHOLE_SUITES

ci_empty  :=
ci_space  := $(ci_empty) $(ci_empty)
ci_filter  = \.($(subst $(ci_space),|,$(strip $(1))))\b

# $(call ci_suite,name,toplevel,test modules,sources and parameters,tests)
define ci_suite
CI_SUITES += $(1)
.PHONY: test-$(1)
test-$(1):
	$$(call sim_cocotb,$(BUILD)/$(1),$(2),$(3),$(RTL_FILES) $(call cover_files,$(4)) $(4),$(SEED),$(call ci_filter,$(5)))
	@$(PYTHON) dv/check_results.py $(BUILD)/$(1)/results.xml
endef

# The same on the logic test subsystem's file list
define ci_lbist_suite
CI_SUITES += $(1)
.PHONY: test-$(1)
test-$(1):
	$$(call sim_cocotb,$(BUILD)/$(1),$(2),$(3),$(LBIST_FILES) $(4),$(SEED),$(call ci_filter,$(5)))
	@$(PYTHON) dv/check_results.py $(BUILD)/$(1)/results.xml
endef

CI_SUITES :=

# Memory BISR on the slice
$(eval $(call ci_suite,ci_tap_reset,tb_slice,test_top_tap,$(SLICE) -GDepth=1,\
  test_dr8_core_reset_release test_done_rule_and_pending_reset test_tap_reset_alone))
$(eval $(call ci_suite,ci_tap,tb_slice,test_top_tap,$(SLICE) -GDepth=1,\
  test_idcode_bypass_capture test_dr9_window_reads))
$(eval $(call ci_suite,ci_repair,tb_slice,test_top_repair,$(SLICE) -GDepth=1,\
  test_dr3_reload_and_refusal test_dr4_refused_bits test_unprogrammable_word))
$(eval $(call ci_suite,ci_path_d1,tb_slice,test_top_path,$(SLICE) -GDepth=1,\
  test_first_access_after_reset test_back_to_back_data_tag test_pslverr_cases))
$(eval $(call ci_suite,ci_review_d3,tb_slice,test_top_review,$(SLICE) -GDepth=3,\
  abort_before_last_op reset_between_body_and_kind))
$(eval $(call ci_suite,ci_collect_d3,tb_slice,test_top_collect,$(SLICE) -GDepth=3,empty_sessions))
$(eval $(call ci_suite,ci_core_reset,tb_slice,test_top_core_reset,$(SLICE_TB) -GDepth=1 $(TRAFFIC),\
  reset_in_load_strobe))
$(eval $(call ci_suite,ci_sched_d1,tb_slice,test_top_sched,$(SLICE) -GDepth=1,\
  broken_chain_alone marker_only_after_reset retest_abort_linnet))

# Logic test subsystem on its harness
$(eval $(call ci_lbist_suite,ci_lbist_run,tb_lbist,test_lbist_run,$(LBIST_RUN),\
  quiesce_latency_cycles good_slice_seeds masked_x_chain second_run_skips_handshake \
  tap_register_access))
$(eval $(call ci_lbist_suite,ci_lbist_boot,tb_lbist,test_lbist_run,$(LBIST_BOOT) -GBootExpect=$$(BOOT_EXPECT),\
  boot_run_twice))
$(eval $(call ci_lbist_suite,ci_lbist_ctl,tb_lbist,test_lbist_ctl,$(LBIST_CTL),\
  start_outside_lbist_mode irq_event_and_clear apb_tap_same_register))
$(eval $(call ci_lbist_suite,ci_lbist_reset,tb_lbist,test_lbist_ctl_reset,$(LBIST_CTL),\
  abort_at_acknowledge core_reset_each_phase slice_reset_each_phase))
$(eval $(call ci_lbist_suite,ci_lbist_tester,tb_lbist,test_lbist_tester,$(TESTER_TB),\
  tester_mode_entry_and_exit compressed_encoded_patterns bypass_stream_and_broken_chain))

# Short logic test suites that run whole: the core reset at random sub-cycle
# offsets against the edge monitor, the tester-mode entry after an exit and the
# cases the specification had left open, a few seconds each
CI_WHOLE_SUITES := lbist_core_reset_run lbist_core_reset_tester lbist_mode_entry lbist_gaps

# The TAP status word on both tops with the synchronizer model, one test each
CI_WHOLE_SUITES += tap_status_tb lbist_tap_status

# Suites of make test, the longest first, so that the parallel run ends sooner
CI_TEST_TARGETS := $(addprefix test-,$(CI_SUITES) $(CI_UNIT_SUITES) $(CI_WHOLE_SUITES))
CI_RESULTS      := $(foreach s,$(CI_SUITES) $(CI_UNIT_SUITES) $(CI_WHOLE_SUITES),$(BUILD)/$(s)/results.xml)

# -----------------------------------------------------------------------------
# Phases of make ci and their limits
# -----------------------------------------------------------------------------
# A limit is a fixed part and CPU seconds shared by the cores, so that it
# follows the job count. Both phases together stay under the CI cut of
# 7,200 s on 2 cores.
ci_limit = $(shell echo $$(( $(1) + $(2) / $(JOBS) )))

CI_CHECKS := lint elab model-check encode-rate \
  $(addprefix formal-,$(FORMAL_NAMES) $(LBIST_FORMAL_NAMES)) $(ERRLOG_CI_CHECKS)
CI_SIMULATIONS := test mutants coverage coverage-lbist $(ERRLOG_CI_TARGETS)

CI_LIMIT_CHECKS      ?= $(call ci_limit,300,1500)
CI_LIMIT_SIMULATIONS ?= $(call ci_limit,600,10800)
