# =============================================================================
# bgw_top.sdc
# Timing constraints of the controller, ASAP7 units (ps)
# =============================================================================

# -----------------------------------------------------------------------------
# Margins and port electricals
# -----------------------------------------------------------------------------
# Core setup: source jitter (about 20) and skew between the trees of separately
# built units (about 30), which no unit's own layout sees
set core_setup_margin 50
# Core hold: skew between separately built units, jitter cancels on one edge
set core_hold_margin  20
# TCK setup: jitter of the tester's clock through its pad, 1% of the period
set tck_setup_margin  200
set tck_hold_margin   20

# Pin capacitances (fF) of asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 and its FF twin,
# the larger corner taken:
#   BUFx2_ASAP7_75t_R  A  0.507 at SS, 0.577 at FF  port buffer of every unit
#   BUFx4f_ASAP7_75t_R A  0.949 at SS, 1.090 at FF  first repeater of a slice wire
# Wire: 100 um at 0.173 fF/um, the platform's signal wire RC (setRC.tcl)
# Clock ports: 20 ps, a point of the library's 5 to 320 ps slew tables and the
# edge of the strong buffer that feeds each unit's clock root
set port_cell         BUFx2_ASAP7_75t_R
set clock_transition  20
set wire_load         17.3
set neighbour_load    [expr {0.577 + $wire_load}]
set repeater_load     [expr {1.090 + $wire_load}]

# Clocks
set core_period 1667
set tck_period  20000

create_clock -name core_clk -period $core_period [get_ports clk_i]
create_clock -name tck      -period $tck_period  [get_ports tck_i]

# The only crossings are two-flop synchronizers with held payload
set_clock_groups -asynchronous -group {core_clk} -group {tck}

set_clock_uncertainty -setup $core_setup_margin [get_clocks core_clk]
set_clock_uncertainty -hold  $core_hold_margin  [get_clocks core_clk]
set_clock_uncertainty -setup $tck_setup_margin  [get_clocks tck]
set_clock_uncertainty -hold  $tck_hold_margin   [get_clocks tck]
set_input_transition $clock_transition [get_ports {clk_i tck_i}]

# The core reset passes two flops of clk_i at both edges, and the TAP reset
# asserts asynchronously and is released through a reset synchronizer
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

# Drive and load
set_driving_cell -lib_cell $port_cell -pin Y [all_inputs -no_clocks]
set_load $neighbour_load [all_outputs]
# Slice-wide outputs are repeated to 136 collars and 17 repair chains
set_load $repeater_load [get_ports {test_req_o* rep_sdi_o rep_shift_o* rep_update_o*}]
