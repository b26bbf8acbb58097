# =============================================================================
# config.mk
# Layout settings of one unit on the ASAP7 platform
# =============================================================================

# The make include sets BGW_UNIT, BGW_VARIANT and BGW_NETLIST for each run
export PLATFORM            = asap7
export DESIGN_NAME         = $(BGW_UNIT)
export DESIGN_NICKNAME     = $(BGW_VARIANT)
export SYNTH_NETLIST_FILES = $(BGW_NETLIST)
export VERILOG_FILES       = $(BGW_NETLIST)
export SDC_FILE            = $(BGW_PNR_DIR)/bgw.sdc

# Corners
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION    = 50
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.62

# The repair unit's image RAM
ifeq ($(BGW_UNIT),bgw_repair)
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram_256x128.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*
export CORE_UTILIZATION    = 35
export CORE_ASPECT_RATIO   = 2
endif

# The logic test subsystem has its own clocks and constraints. The platform's
# barred list keeps its gating cells out of every repair, so the two clock
# gates of the netlist are the only ones.
ifeq ($(BGW_UNIT),bgw_lbist_top)
export SDC_FILE            = $(BGW_PNR_DIR)/bgw_lbist.sdc
endif

# The error logger's event log sits in two register-file macros
ifeq ($(BGW_UNIT),bgw_errlog_top)
export SDC_FILE            = $(BGW_PNR_DIR)/bgw_errlog.sdc
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*
endif

# Per-corner timing and routing figures for the result table
export POST_FINAL_REPORT_TCL = $(BGW_PNR_DIR)/final.tcl
