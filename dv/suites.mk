# =============================================================================
# dv/suites.mk
# cocotb suites run by make test
# =============================================================================

# Design of each testbench, started from random register and memory contents
START_PART_tb_slice               := bgw_top bgw_collar
START_PART_tb_analyze             := bgw_collect bgw_analyze
START_PART_tb_analyze_unit        := bgw_analyze
START_PART_tb_collect             := bgw_collect
START_PART_tb_collar_unit         := bgw_collar
START_PART_tb_march_unit          := bgw_march
START_PART_tb_regs_unit           := bgw_regs bgw_march
START_PART_tb_repair_unit         := bgw_repair
START_PART_bgw_march_order_check  := bgw_march
START_PART_bgw_signature_check    := bgw_collect bgw_analyze
START_PART_bgw_collect_check      := bgw_collect
START_PART_bgw_tap_core           := bgw_tap_core

# The longest suites come first, so the parallel run ends sooner
SLICE_TB := $(CURDIR)/dv/tb/bgw_sram_model.sv $(CURDIR)/dv/tb/bgw_fuse_model.sv \
            $(CURDIR)/dv/tb/bgw_func_traffic.sv $(CURDIR)/dv/tb/bgw_edge_monitor.sv \
            $(CURDIR)/dv/tb/tb_slice.sv $(RTL_DIR)/bgw_collar.sv

# Functional traffic on every macro, with a scoreboard per macro. The other
# slice suites run without it by default, because it lengthened corner_d1 and
# repair_tb by 40 to 70 percent. FUNC_TRAFFIC=1 turns it on there too.
FUNC_TRAFFIC ?= 0
TRAFFIC      := +func_traffic=1 +func_seed=$(SEED)
SLICE        := $(SLICE_TB) +func_traffic=$(FUNC_TRAFFIC) +func_seed=$(SEED)

# Repair delivery on the slice, split to keep each run short
$(eval $(call suite,repair_fuse_tb,tb_slice,test_top_repair,$(SLICE) -GDepth=1 +repair_part=fuse))
$(eval $(call suite,repair_tb,tb_slice,test_top_repair,$(SLICE) -GDepth=1 +repair_part=main))
$(eval $(call suite,repair_err_tb,tb_slice,test_top_repair,$(SLICE) -GDepth=1 +repair_part=error))
$(eval $(call suite,repair_load_tb,tb_slice,test_top_repair,$(SLICE) -GDepth=1 +repair_part=load))
$(eval $(call suite,repair_boot_tb,tb_slice,test_top_repair,$(SLICE) -GDepth=1 +repair_part=boot))

# Test path at collar depths 1 and 3, the boot test on its own
$(eval $(call suite,slice_boot,tb_slice,test_top_path,$(SLICE) -GDepth=1,boot_program_write_refused))
$(eval $(call suite,slice_d3,tb_slice,test_top_path,$(SLICE) -GDepth=3))
$(eval $(call suite,slice_d1,tb_slice,test_top_path,$(SLICE) -GDepth=1,^(?!.*boot_program_write_refused)))

# The TAP on the slice
$(eval $(call suite,tap_tb,tb_slice,test_top_tap,$(SLICE) -GDepth=1 +tap_part=main))
$(eval $(call suite,tap_reset_tb,tb_slice,test_top_tap,$(SLICE) -GDepth=1 +tap_part=reset))

# The TAP status word on the slice with the synchronizer model, whose flops
# resolve a changing bit one cycle late at random. Only the TAP's crossings
# draw, the others keep the exact timing that their assertions check.
SYNC_MODEL      := $(CURDIR)/dv/tb/bgw_sync_metastable.sv
SYNC_MODEL_ARGS := +sync_seed=$(SEED) +sync_scope=u_tap
sync_model_list  = $(patsubst %/bgw_sync.sv,$(SYNC_MODEL),$(1))

# $(call sync_suite,name,toplevel,test modules,sources and parameters,test filter)
define sync_suite
SUITES += $(1)
.PHONY: test-$(1)
test-$(1):
	$$(call sim_cocotb,$(BUILD)/$(1),$(2),$(3),$(call sync_model_list,$(RTL_FILES)) $(4),$(SEED),$(5))
	@$(PYTHON) dv/check_results.py $(BUILD)/$(1)/results.xml
endef

$(eval $(call sync_suite,tap_status_tb,tb_slice,test_top_tap,$(SLICE) -GDepth=1 +tap_part=status $(SYNC_MODEL_ARGS)))

# Sessions under functional traffic at collar depths 1 and 3, two tests a
# suite so that no suite holds up the parallel run
FUNC_SESSIONS := \.(back_to_back_sessions|all_backgrounds)$$
FUNC_REPAIRS  := \.(abort_then_rerun|repair_and_retest)$$
$(eval $(call suite,func_d3,tb_slice,test_top_func,$(SLICE_TB) -GDepth=3 $(TRAFFIC),$(FUNC_SESSIONS)))
$(eval $(call suite,func_d1,tb_slice,test_top_func,$(SLICE_TB) -GDepth=1 $(TRAFFIC),$(FUNC_SESSIONS)))
$(eval $(call suite,func_d3_repair,tb_slice,test_top_func,$(SLICE_TB) -GDepth=3 $(TRAFFIC),$(FUNC_REPAIRS)))
$(eval $(call suite,func_d1_repair,tb_slice,test_top_func,$(SLICE_TB) -GDepth=1 $(TRAFFIC),$(FUNC_REPAIRS)))

# Random abort placements at collar depths 1 and 3
$(eval $(call suite,abort_d1,tb_slice,test_top_abort,$(SLICE) -GDepth=1))
$(eval $(call suite,abort_d3,tb_slice,test_top_abort,$(SLICE) -GDepth=3))

# Core resets off the clock grid in strobe, fuse and hold cycles, under
# functional traffic at collar depths 1 and 3
$(eval $(call suite,core_reset_d1,tb_slice,test_top_core_reset,$(SLICE_TB) -GDepth=1 $(TRAFFIC)))
$(eval $(call suite,core_reset_d3,tb_slice,test_top_core_reset,$(SLICE_TB) -GDepth=3 $(TRAFFIC)))

# Failed preparation, marker-only session and ABORT against retests at
# collar depths 1 and 3
$(eval $(call suite,sched_d1,tb_slice,test_top_sched,$(SLICE) -GDepth=1))
$(eval $(call suite,sched_d3,tb_slice,test_top_sched,$(SLICE) -GDepth=3))

# Collection and analysis on the slice
$(eval $(call suite,collect_top,tb_slice,test_top_collect,$(SLICE) -GDepth=3))
$(eval $(call suite,corner_d1,tb_slice,test_top_corner,$(SLICE) -GDepth=1))
$(eval $(call suite,corner_d3,tb_slice,test_top_corner,$(SLICE) -GDepth=3))

# Abort at a session boundary and core reset in fuse programming
$(eval $(call suite,review_d3,tb_slice,test_top_review,$(SLICE) -GDepth=3))

# Unit tests, the analyzer's own testbench of 2,000 random maps among them
$(eval $(call suite,repair_unit,tb_repair_unit,unit.test_repair_unit,$(CURDIR)/dv/tb/bgw_fuse_model.sv $(CURDIR)/dv/tb/tb_repair_unit.sv))
$(eval $(call suite,regs_unit,tb_regs_unit,unit.test_regs_unit,$(CURDIR)/dv/tb/tb_regs_unit.sv))
$(eval $(call suite,analyze,tb_analyze,test_analyze,$(CURDIR)/dv/tb/tb_analyze.sv))
$(eval $(call suite,march_unit,tb_march_unit,unit.test_march_unit,$(CURDIR)/dv/tb/tb_march_unit.sv))
$(eval $(call suite,collar_unit_data,tb_collar_unit,unit.test_collar_unit,$(RTL_DIR)/bgw_collar.sv $(CURDIR)/dv/tb/tb_collar_unit.sv -GGroup=3))
$(eval $(call suite,collar_unit_tag,tb_collar_unit,unit.test_collar_unit,$(RTL_DIR)/bgw_collar.sv $(CURDIR)/dv/tb/tb_collar_unit.sv -GGroup=16 -GWords=2048 -GBits=72 -GDepth=3 -GReadLat=2 -GReadLatMax=2))
$(eval $(call suite,collar_unit_pad,tb_collar_unit,unit.test_collar_unit,$(RTL_DIR)/bgw_collar.sv $(CURDIR)/dv/tb/tb_collar_unit.sv -GGroup=5 -GDepth=2 -GReadLat=1 -GReadLatMax=3))
$(eval $(call suite,analyze_smoke,tb_analyze_unit,unit.test_analyze_smoke,$(CURDIR)/dv/tb/tb_analyze_unit.sv))
$(eval $(call suite,analyze_smoke_small,tb_analyze_unit,unit.test_analyze_smoke,$(CURDIR)/dv/tb/tb_analyze_unit.sv -GRs=2 -GCs=2))
$(eval $(call suite,analyze_cap,tb_analyze_unit,unit.test_analyze_cap,$(CURDIR)/dv/tb/tb_analyze_unit.sv -GSearchCap=12))
$(eval $(call suite,collect,tb_collect,unit.test_collect_smoke,$(CURDIR)/dv/tb/tb_collect.sv))
$(eval $(call suite,collect_small,tb_collect,unit.test_collect_smoke,$(CURDIR)/dv/tb/tb_collect.sv -GRs=2 -GCs=2))

# Proof properties as concurrent assertions under random stimulus
$(eval $(call suite,formal_signature,bgw_signature_check,unit.test_formal_props,$(CURDIR)/formal/bgw_collect_check.sv $(CURDIR)/formal/bgw_analyze_check.sv $(CURDIR)/formal/bgw_signature_check.sv))
$(eval $(call suite,formal_march,bgw_march_order_check,unit.test_formal_props,$(CURDIR)/formal/bgw_march_order_check.sv))
$(eval $(call suite,formal_collect,bgw_collect_check,unit.test_formal_props,$(CURDIR)/formal/bgw_collect_check.sv))

# Core side of the TAP crossing on its own
$(eval $(call suite,tap_core_unit,bgw_tap_core,unit.test_tap_core_unit,))

# Coverage only: the review tests on the depth-1 slice model, which the
# coverage run builds for the TAP suites, so that no second slice model is
# built
COV_EXTRA_SUITES := review_d1
$(eval $(call cov_suite,review_d1,tb_slice,test_top_review,$(SLICE) -GDepth=1))

# Slice suites of make coverage, the longest first. repair_err_tb holds the
# core reset in mid-shift of a repair chain.
COV_SLICE_SUITES := tap_reset_tb tap_tb review_d1 repair_err_tb
