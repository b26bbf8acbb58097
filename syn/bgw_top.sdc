# =============================================================================
# bgw_top.sdc
# Timing constraints of the controller, ASAP7 units (ps)
# =============================================================================

# Clocks
set core_period 1667
set tck_period  20000

create_clock -name core_clk -period $core_period [get_ports clk_i]
create_clock -name tck      -period $tck_period  [get_ports tck_i]

# The only crossings are two-flop synchronizers with held payload
set_clock_groups -asynchronous -group {core_clk} -group {tck}

# Resets assert asynchronously and are released through reset synchronizers
set_false_path -from [get_ports {rst_ni trst_ni}]

# Core ports
set core_inputs [get_ports {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*
                            boot_en_i fail_i* rep_sdo_i* fuse_rd_ack_i fuse_rd_data_i*
                            fuse_pg_ack_i}]
set core_outputs [get_ports {prdata_o* pready_o pslverr_o irq_o bisr_done_o bisr_pass_o
                             test_req_o* rep_sdi_o rep_shift_o* rep_update_o* fuse_rd_req_o
                             fuse_rd_addr_o* fuse_pg_req_o fuse_pg_addr_o* fuse_pg_data_o*}]

set_input_delay  -clock core_clk -max 500 $core_inputs
set_input_delay  -clock core_clk -min 50  $core_inputs
set_output_delay -clock core_clk -max 500 $core_outputs
set_output_delay -clock core_clk -min 50  $core_outputs

# Test access port, TDO launched on the falling edge
set_input_delay  -clock tck -max 6000 [get_ports {tms_i tdi_i}]
set_input_delay  -clock tck -min 500  [get_ports {tms_i tdi_i}]
set_output_delay -clock tck -max 6000 [get_ports {tdo_o tdo_en_o}]
set_output_delay -clock tck -min 500  [get_ports {tdo_o tdo_en_o}]
