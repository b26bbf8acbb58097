# =============================================================================
# bgw_collar.sdc
# Timing constraints of one collar, ASAP7 units (ps)
# =============================================================================

set core_period 1667

create_clock -name core_clk -period $core_period [get_ports clk_i]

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
