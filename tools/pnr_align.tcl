# =============================================================================
# tools/pnr_align.tcl
# Virtual clocks follow the unit's clock tree
# =============================================================================

align_virtual_clocks -follow
