# =============================================================================
# bgw_collar.sdc
# Timing constraints of one collar, ASAP7 units (ps)
# =============================================================================

# -----------------------------------------------------------------------------
# Margins and port electricals
# -----------------------------------------------------------------------------
# Core setup: source jitter (about 20) and skew between the trees of separately
# built units (about 30), which no unit's own layout sees
set core_setup_margin 50
# Core hold: skew between separately built units, jitter cancels on one edge
set core_hold_margin  20

# Pin capacitances (fF) of asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 and its FF twin,
# the larger corner taken:
#   BUFx2_ASAP7_75t_R  A  0.507 at SS, 0.577 at FF  port buffer of every unit
#   BUFx4f_ASAP7_75t_R A  0.949 at SS, 1.090 at FF  first repeater of a slice wire
# Wire: 100 um at 0.173 fF/um, the platform's signal wire RC (setRC.tcl)
# Clock port: 20 ps, a point of the library's 5 to 320 ps slew tables and the
# edge of the strong buffer that feeds each unit's clock root
set port_cell         BUFx2_ASAP7_75t_R
set clock_transition  20
set wire_load         17.3
set neighbour_load    [expr {0.577 + $wire_load}]
set repeater_load     [expr {1.090 + $wire_load}]

# Clock
set core_period 1667

create_clock -name core_clk -period $core_period [get_ports clk_i]
set_clock_uncertainty -setup $core_setup_margin [get_clocks core_clk]
set_clock_uncertainty -hold  $core_hold_margin  [get_clocks core_clk]
set_input_transition $clock_transition [get_ports clk_i]

# Reset asserts asynchronously and is released by the slice's synchronizer
set_false_path -from [get_ports rst_ni]

# The functional port passes through the collar on its way to the macro
set collar_inputs [get_ports {test_req_i* func_ce_i func_we_i func_addr_i* func_wdata_i*
                              mem_rdata_i*}]
set collar_outputs [get_ports {fail_o* func_rdata_o* func_hold_o mem_ce_o mem_we_o mem_addr_o*
                               mem_wdata_o*}]

set_input_delay  -clock core_clk -max 300 $collar_inputs
set_input_delay  -clock core_clk -min 50  $collar_inputs
set_output_delay -clock core_clk -max 300 $collar_outputs
set_output_delay -clock core_clk -min 50  $collar_outputs

# Drive and load
set_driving_cell -lib_cell $port_cell -pin Y [all_inputs -no_clocks]
set_load $neighbour_load [all_outputs]
# The fail bus is repeated across the slice to collection
set_load $repeater_load [get_ports fail_o*]
