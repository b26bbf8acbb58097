# =============================================================================
# tools/equiv.mk
# Equivalence of synthesized and routed netlists to the RTL
# =============================================================================

EQ_DIR     := $(BUILD)/eq
EQ_BUDGET  ?= 1800
EQ_THREADS ?= 3
comma      := ,
space      := $(subst ,, )
EQ_LIBS     = $(subst $(space),$(comma)$(space),$(foreach lib,$(SYNTH_LIBS),'$(lib)'))

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------
# name | top | sdc | file list | clocks | parameters
EQ_UNITS := bgw_regs bgw_march bgw_collect bgw_analyze bgw_repair bgw_tap \
            bgw_collar_data bgw_collar_tag bgw_top_boxed

bgw_regs_eq        := bgw_regs    syn/bgw_top.sdc    rtl/bgw.f        clk_i
bgw_march_eq       := bgw_march   syn/bgw_top.sdc    rtl/bgw.f        clk_i
bgw_collect_eq     := bgw_collect syn/bgw_top.sdc    rtl/bgw.f        clk_i
bgw_analyze_eq     := bgw_analyze syn/bgw_top.sdc    rtl/bgw.f        clk_i
bgw_repair_eq      := bgw_repair  syn/bgw_top.sdc    rtl/bgw.f        clk_i
bgw_tap_eq         := bgw_tap     syn/bgw_top.sdc    rtl/bgw.f        clk_i,tck_i
bgw_collar_data_eq := bgw_collar  syn/bgw_collar.sdc rtl/bgw_collar.f clk_i \
                      Depth=3 ReadLat=1 ReadLatMax=2
bgw_collar_tag_eq  := bgw_collar  syn/bgw_collar.sdc rtl/bgw_collar.f clk_i \
                      Group=16 Words=2048 Bits=72 Depth=3 ReadLat=2 ReadLatMax=2
bgw_top_boxed_eq   := bgw_top     syn/bgw_top.sdc    rtl/bgw.f        clk_i,tck_i

# The whole top is too large for one proof, so its wiring and reset
# synchronizers are proved with the eight collection and analysis units as
# black boxes, which their own proofs cover
bgw_top_boxed_boxes := bgw_collect bgw_analyze

# The logic test subsystem is proved as the routed netlist of make pnr-lbist.
# Both sides read the clock gate wrapper as its binding to the gating cell, as
# synthesis does, because the checker found no partner for the wrapper's latch
# model in the cell. The wrapper's model is therefore not compared with the
# cell, whose function the checker takes from Liberty.
EQ_LAYOUT_UNITS := bgw_lbist_top

bgw_lbist_top_eq       := bgw_lbist_top syn/bgw_lbist.sdc $(EQ_DIR)/bgw_lbist_top/bgw_lbist_eq.f \
                          clk_i,tck_i,test_clk_i
bgw_lbist_top_ref_libs := $(filter %_SEQ_RVT_SS_nldm_220123.lib,$(SYNTH_LIBS))

define eq_prepare_bgw_lbist_top
	@mkdir -p $(EQ_DIR)/bgw_lbist_top
	@sed -e '/^bgw_clk_gate\.sv$$/d' -e 's|^|$(CURDIR)/rtl/|' rtl/bgw_lbist.f > $(EQ_DIR)/bgw_lbist_top/bgw_lbist_eq.f
	@echo "$(CURDIR)/syn/bgw_clk_gate_asap7.sv" >> $(EQ_DIR)/bgw_lbist_top/bgw_lbist_eq.f
endef

eq_top    = $(word 1,$($(1)_eq))
eq_sdc    = $(word 2,$($(1)_eq))
eq_list   = $(word 3,$($(1)_eq))
eq_clocks = $(word 4,$($(1)_eq))
eq_params = $(wordlist 5,99,$($(1)_eq))

# -----------------------------------------------------------------------------
# Steps
# -----------------------------------------------------------------------------
# The checker refuses inputs in its working folder and paths through links,
# so every input is written or copied into in/ below the run folder.

# Synthesis with the stages that guide the proof
# $(call eq_synth,name)
define eq_synth
	@mkdir -p $(EQ_DIR)/$(1)/in
	@rm -rf $(EQ_DIR)/$(1)/in/stages
	SYNTH_STAGES=$(EQ_DIR)/$(1)/in/stages SYNTH_LIBS="$(SYNTH_LIBS)" \
	  $(if $($(1)_boxes),SYNTH_BLACKBOX="$($(1)_boxes)") \
	  gatesyn tools/synth.tcl $(call eq_top,$(1)) $(call eq_sdc,$(1)) $(call eq_list,$(1)) \
	  $(EQ_DIR)/$(1)/in/netlist rtl $(call eq_params,$(1)) \
	  > $(EQ_DIR)/$(1)/synth.log 2>&1 || (tail -20 $(EQ_DIR)/$(1)/synth.log; exit 1)
	@grep -E "FLOW-040" $(EQ_DIR)/$(1)/synth.log
endef

# Reference: the RTL as one flat module of word-level cells, written into the
# run folder's in/ (the unit's own folder unless a second argument names one)
# $(call eq_ref,name[,run folder])
define eq_ref
	@mkdir -p $(EQ_DIR)/$(or $(2),$(1))/in
	gatesyn ref --top $(call eq_top,$(1)) $(addprefix --lib ,$($(1)_ref_libs)) --lib $(lastword $(SYNTH_LIBS)) \
	  $(addprefix --blackbox ,$($(1)_boxes)) \
	  -I rtl -D BGW_RAM_MACRO=1 $(addprefix -G,$(call eq_params,$(1))) -F $(call eq_list,$(1)) \
	  -o $(EQ_DIR)/$(or $(2),$(1))/in/ref.v --findings $(EQ_DIR)/$(or $(2),$(1))/ref.findings \
	  > $(EQ_DIR)/$(or $(2),$(1))/ref.log 2>&1 || (tail -20 $(EQ_DIR)/$(or $(2),$(1))/ref.log; exit 1)
	@grep -vE "^(wire|memory|module|file|box) |^/\*" $(EQ_DIR)/$(or $(2),$(1))/ref.findings \
	  | sed 's/^/$(1) reference finding: /' || true
endef

# Job file and proof; only exit 0 passes
# $(call eq_prove,run folder,unit,netlist file in in/,hint list,ignored cells)
define eq_prove
	@rm -f $(EQ_DIR)/$(1)/verdict $(EQ_DIR)/$(1)/rc
	sed -e "s|@NETLIST@|$(3)|" -e "s|@TOP@|$(call eq_top,$(2))|" \
	  -e "s|@LIBS@|$(EQ_LIBS)|" -e "s|@CLOCKS@|$(call eq_clocks,$(2))|" \
	  -e "s|@HINTS@|$(4)|" -e "s|@GOLDEN_X@|$(or $($(2)_golden_x),free)|" -e "s|@BUDGET@|$(EQ_BUDGET)|" -e "s|@THREADS@|$(EQ_THREADS)|" \
	  tools/eqcheck_job.yaml > $(EQ_DIR)/$(1)/job.yaml
	$(if $(findstring $(comma),$(call eq_clocks,$(2))),echo "control_rule: off" >> $(EQ_DIR)/$(1)/job.yaml)
	$(if $(strip $(5)),echo "ignored_cells: [$(5)]" >> $(EQ_DIR)/$(1)/job.yaml)
	cd $(EQ_DIR)/$(1) && eqcheck --config job.yaml > eqcheck.out 2>&1; echo $$? > rc
	@grep -h "Verdict" $(EQ_DIR)/$(1)/eqcheck.out | sed 's/^.*Verdict/$(1): Verdict/' | tee $(EQ_DIR)/$(1)/verdict
	@test "$$(cat $(EQ_DIR)/$(1)/rc)" = 0
endef

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
.PHONY: equiv $(addprefix equiv-,$(EQ_UNITS) $(EQ_LAYOUT_UNITS)) equiv-routed

# Synthesized netlists, one unit at a time
equiv:
	@rm -f $(EQ_DIR)/summary
	-@for unit in $(EQ_UNITS); do \
	  $(MAKE) --no-print-directory equiv-$$unit; \
	  echo "$$unit $$(cat $(EQ_DIR)/$$unit/rc 2>/dev/null || echo none)" >> $(EQ_DIR)/summary; \
	done
	@cat $(EQ_DIR)/summary
	@! grep -vE " 0$$" $(EQ_DIR)/summary > /dev/null

$(addprefix equiv-,$(EQ_UNITS) $(EQ_LAYOUT_UNITS)): equiv-%:
	$(call eq_prepare_$*)
	$(call eq_synth,$*)
	$(call eq_ref,$*)
	$(call eq_prove,$*,$*,netlist.v,'in/stages')

# Tap, filler and decap cells have no function and no Liberty model
EQ_PHYSICAL = $(shell grep -ohE '^\s*(TAPCELL|FILLER|DECAP)[A-Za-z0-9_]*' $(NETLIST) 2>/dev/null \
                | sort -u | sed "s/^ *//;s/.*/'&'/" | paste -sd, | sed 's/,/, /g')

# A routed netlist against the RTL of its unit. The reference is written again
# from the RTL in the routed run's own folder at every run, so a reference that
# an earlier revision left in the build folder never stands for this RTL. The
# stages of the synthesis that fed the layout guide the proof best, so STAGES
# may name them; else the stages of this include's own synthesis of the unit
# are taken, and that synthesis runs first if the folder holds none. Stages are
# hints only: the checker proves every point it matches through them.
# make equiv-routed UNIT=bgw_march NETLIST=path/6_final.v [STAGES=folder]
equiv-routed:
	@test -n "$(UNIT)" -a -f "$(NETLIST)" || (echo "give UNIT and NETLIST"; exit 1)
	@test -n "$(STAGES)" -o -d $(EQ_DIR)/$(UNIT)/in/stages || $(MAKE) --no-print-directory equiv-$(UNIT)
	@mkdir -p $(EQ_DIR)/$(UNIT)_routed/in
	rm -rf $(EQ_DIR)/$(UNIT)_routed/in/* $(EQ_DIR)/$(UNIT)_routed/ref.log $(EQ_DIR)/$(UNIT)_routed/ref.findings
	$(call eq_prepare_$(UNIT))
	$(call eq_ref,$(UNIT),$(UNIT)_routed)
	cp -r $(or $(STAGES),$(EQ_DIR)/$(UNIT)/in/stages) $(EQ_DIR)/$(UNIT)_routed/in/stages
	cp $(NETLIST) $(EQ_DIR)/$(UNIT)_routed/in/routed.v
	$(call eq_prove,$(UNIT)_routed,$(UNIT),routed.v,'in/stages',$(EQ_PHYSICAL))
