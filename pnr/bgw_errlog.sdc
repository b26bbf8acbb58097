# =============================================================================
# bgw_errlog.sdc
# Layout constraints of the error logger (ps)
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
set core_period 1667

create_clock -name core_clk -period $core_period [get_ports clk_i]

# The on-chip neighbours of every port have a clock tree like this one, so the
# ports count from a virtual clock that the router aligns with the tree
create_clock -name core_virtual -period $core_period

# -----------------------------------------------------------------------------
# Resets
# -----------------------------------------------------------------------------
# Both resets carry delays like every other port, but their paths are false.
# por_ni asserts asynchronously and is released through a reset synchronizer,
# and rst_ni enters through a two-flop synchronizer of both edges.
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
