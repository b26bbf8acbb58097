# =============================================================================
# tools/pnr_final.tcl
# Final figures with the virtual clocks held
# =============================================================================

# The router keeps virtual clocks on one latency over both corners while they
# follow the tree (LPN-0102). Following is stopped here, so that the figures
# can time each corner against its own tree.
align_virtual_clocks -stop
set ::env(BGW_CORNER_CLOCKS) 1
source [file join [file dirname [file dirname [file normalize [info script]]]] pnr final.tcl]
