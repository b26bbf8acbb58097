# =============================================================================
# bgw_errlog.sdc
# Layout constraints of the error logger (ps)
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

# Every input but the clock enters through the port buffer BUFx2_ASAP7_75t_R.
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

# The clock reaches the port with a 20 ps edge, a point of the libraries'
# transition index (5 to 320 ps), from which the router's tree starts
set clock_transition    20

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
set core_period 1667

create_clock -name core_clk -period $core_period [get_ports clk_i]

# The on-chip neighbours of every port have a clock tree like this one, so the
# ports count from a virtual clock that the router aligns with the tree
create_clock -name core_virtual -period $core_period

# Margins and clock edge
set_clock_uncertainty -setup $core_setup_margin [get_clocks {core_clk core_virtual}]
set_clock_uncertainty -hold  $core_hold_margin  [get_clocks {core_clk core_virtual}]

set_input_transition $clock_transition [get_ports clk_i]
set_driving_cell -lib_cell $port_buffer -pin Y [all_inputs -no_clocks]

# -----------------------------------------------------------------------------
# Resets
# -----------------------------------------------------------------------------
# Both resets carry delays like every other port, but their paths are false.
# por_ni asserts asynchronously and is released through a reset synchronizer,
# and rst_ni enters through a three-stage synchronizer of both edges.
set reset_inputs [get_ports {por_ni rst_ni}]

set_input_delay -clock core_virtual -max 500 $reset_inputs
set_input_delay -clock core_virtual -min 50  $reset_inputs
set_false_path -from $reset_inputs

# -----------------------------------------------------------------------------
# APB slave and interrupt outputs
# -----------------------------------------------------------------------------
# The APB master and the interrupt controller sit near the logger. 500 ps
# covers their register's clock to output or setup with the wire, and 50 ps is
# the shortest such path at the fast corner.
set apb_inputs  [get_ports {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set apb_outputs [get_ports {prdata_o* pready_o pslverr_o irq_o fatal_o}]

set_input_delay  -clock core_virtual -max 500 $apb_inputs
set_input_delay  -clock core_virtual -min 50  $apb_inputs
set_output_delay -clock core_virtual -max 500 $apb_outputs
set_output_delay -clock core_virtual -min 50  $apb_outputs
set_load $neighbour_load $apb_outputs

# -----------------------------------------------------------------------------
# Slice ports
# -----------------------------------------------------------------------------
# Reports and lookup sets come from the far side of the slice and go straight
# into a register at the port, so they get 800 ps of the cycle for the wire.
set slice_registered [get_ports {data_err_valid_i data_err_i* tag_err_valid_i tag_err_i*
                                 lookup_set_i*}]

set_input_delay -clock core_virtual -max 800 $slice_registered
set_input_delay -clock core_virtual -min 50  $slice_registered

# The acknowledge is compared with the request's tag before its register, so
# it keeps the 500 ps of a near neighbour.
set slice_ack [get_ports {retire_ack_i retire_ack_tag_i*}]

set_input_delay -clock core_virtual -max 500 $slice_ack
set_input_delay -clock core_virtual -min 50  $slice_ack

# Every slice output leaves a register. 500 ps holds the wire across the
# slice and the setup of the slice's register.
set slice_outputs [get_ports {retire_req_o retire_set_o* retire_way_o* retire_tag_o*
                              lookup_mask_o*}]

set_output_delay -clock core_virtual -max 500 $slice_outputs
set_output_delay -clock core_virtual -min 50  $slice_outputs
set_load $repeated_load $slice_outputs
