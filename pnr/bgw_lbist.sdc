# =============================================================================
# bgw_lbist.sdc
# Layout constraints of the logic test subsystem (ps)
# =============================================================================

# -----------------------------------------------------------------------------
# Margins, port drive and port load
# -----------------------------------------------------------------------------
# Clock uncertainty. The setup margin of the core clock holds the source's
# jitter (about 20 ps) and the skew between the trees of separately built
# units (about 30 ps), which no unit's own layout sees.
set core_setup_margin   50
# Hold keeps that skew alone, as jitter does not act within one edge
set core_hold_margin    20
# Jitter of the tester's clock through its pad, 1% of the period
set tck_setup_margin    200
set test_setup_margin   100
# Skew between units, as on the core clock
set tck_hold_margin     20
set test_hold_margin    20

# Every input but the clocks enters through the port buffer BUFx2_ASAP7_75t_R.
# An output sees 100 um of signal wire at 0.173 fF/um (set_wire_rc -signal in
# the platform's setRC.tcl) and then a neighbour's port buffer or, on a wire
# repeated across the slice, a BUFx4f_ASAP7_75t_R repeater. Pin A loads are
# from asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz, the larger of the two
# corners (SS: 0.507 fF and 0.949 fF), and are used at both corners.
set port_buffer         BUFx2_ASAP7_75t_R
set buffer_pin_load     0.577
set repeater_pin_load   1.090
set wire_load           [expr {100 * 0.173}]
set neighbour_load      [expr {$buffer_pin_load + $wire_load}]
set repeated_load       [expr {$repeater_pin_load + $wire_load}]

# The clocks reach the port with a 20 ps edge, a point of the libraries'
# transition index (5 to 320 ps), from which the router's tree starts
set clock_transition    20

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
set core_period 1667
set tck_period  20000
set test_period 10000

create_clock -name core_clk -period $core_period [get_ports clk_i]
create_clock -name tck      -period $tck_period  [get_ports tck_i]
create_clock -name test_clk -period $test_period [get_ports test_clk_i]

# Gated scan clocks, which reach the LFSR, the MISR and scan_clk_o through the
# multiplexer. Flattened levels are joined by dots.
set gate_core   [get_pins u_occ.u_gate_core.u_cell/GCLK]
set gate_tester [get_pins u_occ.u_gate_tester.u_cell/GCLK]

create_generated_clock -name scan_core -source [get_ports clk_i] -master_clock core_clk \
  -divide_by 1 $gate_core
create_generated_clock -name scan_test -source [get_ports test_clk_i] -master_clock test_clk \
  -divide_by 1 $gate_tester

# The slice's chains are clocked by scan_clk_o, so the chain ports are timed
# against the scan clocks as they leave at that port, multiplexer and output
# wire included. scan_clk_o itself carries these clocks and no data delay.
create_generated_clock -name scan_core_out -source $gate_core -master_clock scan_core \
  -divide_by 1 [get_ports scan_clk_o]
create_generated_clock -name scan_test_out -source $gate_tester -master_clock scan_test \
  -divide_by 1 -add [get_ports scan_clk_o]

# The on-chip neighbours of the core ports have a clock tree like this one, so
# those ports count from a virtual clock that the router aligns with the tree
create_clock -name core_virtual -period $core_period

# The core and tester domains meet only through two-flop synchronizers, and
# through mode, mask and gate enables that change only while the tester holds
# test_clk_i low. The two scan clocks never run at once, because the
# multiplexer select moves only while both gated clocks are stopped.
set_clock_groups -asynchronous \
  -group {core_clk core_virtual scan_core scan_core_out} \
  -group {test_clk scan_test scan_test_out} \
  -group {tck}

# Margins and clock edges
set core_clocks [get_clocks {core_clk core_virtual scan_core scan_core_out}]
set test_clocks [get_clocks {test_clk scan_test scan_test_out}]

set_clock_uncertainty -setup $core_setup_margin $core_clocks
set_clock_uncertainty -hold  $core_hold_margin  $core_clocks
set_clock_uncertainty -setup $test_setup_margin $test_clocks
set_clock_uncertainty -hold  $test_hold_margin  $test_clocks
set_clock_uncertainty -setup $tck_setup_margin  [get_clocks tck]
set_clock_uncertainty -hold  $tck_hold_margin   [get_clocks tck]

set_input_transition $clock_transition [get_ports {clk_i tck_i test_clk_i}]
set_driving_cell -lib_cell $port_buffer -pin Y [all_inputs -no_clocks]

# -----------------------------------------------------------------------------
# Resets
# -----------------------------------------------------------------------------
# The reset pins carry delays like every other port, but their paths are
# false, because each reset asserts asynchronously and is released through a
# reset synchronizer.
set_input_delay  -clock core_virtual -max 500  [get_ports {rst_ni slice_rst_ni}]
set_input_delay  -clock core_virtual -min 50   [get_ports {rst_ni slice_rst_ni}]
set_input_delay  -clock tck          -max 6000 [get_ports trst_ni]
set_input_delay  -clock tck          -min 500  [get_ports trst_ni]
set_false_path -from [get_ports {rst_ni trst_ni slice_rst_ni}]

# -----------------------------------------------------------------------------
# Core ports
# -----------------------------------------------------------------------------
set core_inputs  [get_ports {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*
                             boot_en_i quiesce_ack_i}]
set core_outputs [get_ports {prdata_o* pready_o pslverr_o irq_o lbist_done_o lbist_pass_o
                             test_mode_o quiesce_req_o}]

set_input_delay  -clock core_virtual -max 500 $core_inputs
set_input_delay  -clock core_virtual -min 50  $core_inputs
set_output_delay -clock core_virtual -max 500 $core_outputs
set_output_delay -clock core_virtual -min 50  $core_outputs

# test_mode_o spreads across the slice, the rest reach a neighbour
set_load $neighbour_load [get_ports {prdata_o* pready_o pslverr_o irq_o lbist_done_o lbist_pass_o
                                     quiesce_req_o}]
set_load $repeated_load  [get_ports test_mode_o]

# -----------------------------------------------------------------------------
# Slice chains
# -----------------------------------------------------------------------------
# The delays hold the slice wire and the slice register's clock to output or
# setup, for both scan clocks.
set chain_inputs  [get_ports {chain_so_i*}]
set chain_outputs [get_ports {chain_si_o* scan_en_o}]

foreach scan_clock {scan_core_out scan_test_out} {
  set_input_delay  -clock $scan_clock -max 500 -add_delay $chain_inputs
  set_input_delay  -clock $scan_clock -min 50  -add_delay $chain_inputs
  set_output_delay -clock $scan_clock -max 500 -add_delay $chain_outputs
  set_output_delay -clock $scan_clock -min 50  -add_delay $chain_outputs
}

set_load $repeated_load [get_ports scan_clk_o]
set_load $repeated_load $chain_outputs

# -----------------------------------------------------------------------------
# Tester pins, 100 MHz
# -----------------------------------------------------------------------------
# Inputs change from 1 ns after the falling edge of test_clk_i to 2 ns before
# its rising edge. The channel outputs are budgeted for a strobe 2 ns before
# the rising edge with a 0.5 ns window, so they may change from 1.5 ns before
# that edge.
set tester_inputs  [get_ports {tester_se_i tester_update_i tester_si_i*}]
set tester_outputs [get_ports {tester_so_o*}]

set_input_delay  -clock test_clk -max 8000 $tester_inputs
set_input_delay  -clock test_clk -min 6000 $tester_inputs
set_output_delay -clock test_clk -max 2000 $tester_outputs
set_output_delay -clock test_clk -min 1500 $tester_outputs

# The tester and TAP outputs run to the pad ring on repeated wires
set_load $repeated_load $tester_outputs

# tester_so_o follows chain_so_i through the compactor only in a tester mode.
# The tester holds test_clk_i low for G + K + 10 core cycles around a capture
# burst, so the last capture pulse comes at least seven core cycles before the
# next rising edge and over 9 ns before its strobe. The path from a capture
# pulse is therefore false, as the clock groups already imply. Shift values
# are launched by scan_test_out and timed against test_clk above.
set_false_path -from [get_clocks scan_core_out] -to $tester_outputs

# -----------------------------------------------------------------------------
# Test access port, TDO launched on the falling edge
# -----------------------------------------------------------------------------
set_input_delay  -clock tck -max 6000 [get_ports {tms_i tdi_i}]
set_input_delay  -clock tck -min 500  [get_ports {tms_i tdi_i}]
set_output_delay -clock tck -max 6000 [get_ports {tdo_o tdo_en_o}]
set_output_delay -clock tck -min 500  [get_ports {tdo_o tdo_en_o}]

set_load $repeated_load [get_ports {tdo_o tdo_en_o}]
