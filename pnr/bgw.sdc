# =============================================================================
# bgw.sdc
# Layout constraints of every unit, ASAP7 units (ps)
# =============================================================================

# Each unit is told by a port that only it has
set design ""
foreach {unit port} {bgw_regs prog_o* bgw_march prog_i* bgw_collect spares_i*
                     bgw_analyze bank_child_i* bgw_repair cmd_i* bgw_tap tms_i
                     bgw_collar mem_rdata_i*} {
  if {[llength [get_ports -quiet $port]]} {
    set design $unit
  }
}
if {$design eq ""} {
  error "bgw.sdc: no unit of the block has these ports"
}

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

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
set core_period 1667
set tck_period  20000

# Port delays count from virtual clocks, which the router aligns with the unit's
# own clock tree, so a neighbour with a similar tree is modelled at every step.
if {[llength [get_ports -quiet clk_i]]} {
  create_clock -name core_clk -period $core_period [get_ports clk_i]
}
if {[llength [get_ports -quiet tck_i]]} {
  create_clock -name tck -period $tck_period [get_ports tck_i]
}
create_clock -name core_virtual -period $core_period
create_clock -name tck_virtual  -period $tck_period

# The only crossings between the two clocks are two-flop synchronizers with a
# payload held until the handshake completes
set_clock_groups -asynchronous \
  -group [get_clocks {core_clk core_virtual} -quiet] \
  -group [get_clocks {tck tck_virtual} -quiet]

set core_clocks [get_clocks -quiet {core_clk core_virtual}]
set tck_clocks  [get_clocks -quiet {tck tck_virtual}]
set_clock_uncertainty -setup $core_setup_margin $core_clocks
set_clock_uncertainty -hold  $core_hold_margin  $core_clocks
set_clock_uncertainty -setup $tck_setup_margin  $tck_clocks
set_clock_uncertainty -hold  $tck_hold_margin   $tck_clocks
set_input_transition $clock_transition [get_ports -quiet {clk_i tck_i}]

# Drive and load, with the slice-wide outputs repeated to 136 collars
# (test_req_o), to 17 repair chains and from every collar to collection
set_driving_cell -lib_cell $port_cell -pin Y [all_inputs -no_clocks]
set_load $neighbour_load [all_outputs]
foreach {unit ports} {bgw_march  {req_o*}
                      bgw_repair {rep_sdi_o rep_shift_o* rep_update_o*}
                      bgw_collar {fail_o*}} {
  if {$design eq $unit} {
    set_load $repeater_load [get_ports $ports]
  }
}

# -----------------------------------------------------------------------------
# Budgets
# -----------------------------------------------------------------------------
# A link between two units crosses the boundary at a time after the clock edge.
# The driver must have its output there by then, and the receiver gets the rest
# of the cycle.
# Clock to Q of a reset register at the slow corner (120), the port buffers,
# the wire between units and the skew to the earliest register of the tree
set launch      300
# Clock to Q at the fast corner
set early       15
# Spread of the largest unit's clock tree, earliest to latest register
set tree_spread 100
# Repeated wire between the controller and the farthest collar
set slice_wire  400

# Ports of the block keep the budgets of the block's synthesis constraints
set block_max   500
set block_min   50
set collar_max  300
set collar_min  50
set tap_max     6000
set tap_min     500

proc link_inputs {ports boundary} {
  set_input_delay -clock core_virtual -max $boundary $ports
  set_input_delay -clock core_virtual -min $::early $ports
}

# Hold across a link is met on the receiving side, whose input check already
# counts its own tree from the earliest register to the latest. The driver's
# check leaves that spread out, so it is not counted twice.
proc link_outputs {ports boundary} {
  set_output_delay -clock core_virtual -max [expr {$::core_period - $boundary}] $ports
  set_output_delay -clock core_virtual -min [expr {$::tree_spread - $::early}] $ports
}

proc block_ports {inputs outputs max min {clock core_virtual}} {
  if {[llength $inputs]} {
    set_input_delay -clock $clock -max $max $inputs
    set_input_delay -clock $clock -min $min $inputs
  }
  if {[llength $outputs]} {
    set_output_delay -clock $clock -max $max $outputs
    set_output_delay -clock $clock -min $min $outputs
  }
}

# Link boundaries. Most links are launched by a register, so the boundary is
# that register's clock to Q and the wire between units. Links with logic on
# both sides split the cycle by the logic depth that synthesis gives each side.
set registered    $launch
set across_slice  [expr {$launch + $slice_wire}]
set abort_link    800
set busy_link     800
set ready_link    500

set bank_link     800
set child_link    920

# The reset comes from the slice's reset synchronizer, a core-clock register
if {[llength [get_ports -quiet rst_ni]]} {
  link_inputs [get_ports rst_ni] $registered
}

# -----------------------------------------------------------------------------
# Ports by unit
# -----------------------------------------------------------------------------
switch -- $design {
  bgw_regs {
    block_ports [get_ports {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*
                            boot_en_i}] \
                [get_ports {prdata_o* pready_o pslverr_o irq_o bisr_done_o bisr_pass_o}] \
                $block_max $block_min
    link_inputs  [get_ports {tap_req_i* start_ready_i test_req_i* eos_i*
                             eos_abort_i* idle_free_i* rep_done_i rep_status_i* image_valid_i
                             win_ack_i win_rdata_i*}] $registered
    link_inputs  [get_ports fail_i*] $across_slice
    link_inputs  [get_ports march_busy_i] $busy_link
    link_inputs  [get_ports rep_cmd_ready_i] $ready_link
    link_outputs [get_ports {tap_rsp_o* tap_status_o* prog_o* last_elem_o* bg_mask_o*
                             start_valid_o start_group_o* rep_cmd_valid_o rep_cmd_o*
                             rep_group_o* rep_apply_o win_req_o win_macro_o* win_word_o*}] \
                 $registered
    link_outputs [get_ports abort_o] $abort_link
  }

  bgw_march {
    link_inputs  [get_ports {prog_i* last_elem_i* bg_mask_i* start_valid_i start_group_i*}] \
                 $registered
    link_inputs  [get_ports abort_i] $abort_link
    link_outputs [get_ports {start_ready_o req_o*}] $registered
    link_outputs [get_ports busy_o] $busy_link
  }

  bgw_collect {
    link_inputs  [get_ports fail_i*] $across_slice
    link_inputs  [get_ports {spares_valid_i spares_i* bank_release_i}] $registered
    link_outputs [get_ports {idle_free_o eos_o eos_abort_o bank_valid_o}] $registered
    link_outputs [get_ports {bank_hdr_o* bank_parent_o*}] $bank_link
    link_outputs [get_ports bank_child_o*] $child_link
  }

  bgw_analyze {
    link_inputs  [get_ports {bank_valid_i result_ready_i}] $registered
    link_inputs  [get_ports {bank_hdr_i* bank_parent_i*}] $bank_link
    link_inputs  [get_ports bank_child_i*] $child_link
    link_outputs [get_ports {bank_release_o result_valid_o result_o*}] $registered
  }

  bgw_repair {
    block_ports [get_ports {rep_sdo_i* fuse_rd_ack_i fuse_rd_data_i* fuse_pg_ack_i}] \
                [get_ports {rep_sdi_o rep_shift_o* rep_update_o* fuse_rd_req_o fuse_rd_addr_o*
                            fuse_pg_req_o fuse_pg_addr_o* fuse_pg_data_o*}] \
                $block_max $block_min
    link_inputs  [get_ports {cmd_valid_i cmd_i* cmd_group_i* cmd_apply_i spares_ready_i*
                             result_valid_i* result_i* win_req_i win_macro_i* win_word_i*}] \
                 $registered
    link_outputs [get_ports {done_o status_o* image_valid_o spares_valid_o* spares_o*
                             result_ready_o* win_ack_o win_rdata_o*}] $registered
    link_outputs [get_ports cmd_ready_o] $ready_link
  }

  bgw_tap {
    # Tester budgets, with TDO launched on the falling edge of TCK
    block_ports [get_ports {tms_i tdi_i}] [get_ports {tdo_o tdo_en_o}] \
                $tap_max $tap_min tck_virtual
    # TCK reset from its own synchronizer
    set_input_delay -clock tck_virtual -max $launch [get_ports trst_ni]
    set_input_delay -clock tck_virtual -min $early  [get_ports trst_ni]
    link_inputs  [get_ports {reg_rsp_i* status_i*}] $registered
    link_outputs [get_ports reg_req_o*] $registered
  }

  bgw_collar {
    block_ports [get_ports {func_ce_i func_we_i func_addr_i* func_wdata_i* mem_rdata_i*}] \
                [get_ports {func_rdata_o* func_hold_o mem_ce_o mem_we_o mem_addr_o*
                            mem_wdata_o*}] \
                $collar_max $collar_min
    link_inputs  [get_ports test_req_i*] $across_slice
    link_outputs [get_ports fail_o*] $registered
  }
}
