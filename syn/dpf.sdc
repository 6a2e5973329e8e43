# ============================================================================
# dpf.sdc : Clock and port timing of the block and its units, ps
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

set clk_period 2500.0

create_clock -name clk -period $clk_period [get_ports clk_i]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# An input is driven by a flop of a neighbouring unit, through that unit's
# output logic and the top-level wire, and given a fifth of the cycle.
set input_delay_max  [expr {0.20 * $clk_period}]

# An input changes no earlier than a neighbour's flop can switch and its wire
# carry the change at the fast corner, taken as 50 ps after its clock.
set input_delay_min  [expr {0.02 * $clk_period}]

# An output feeds the input logic of the receiving unit and its setup, over
# the top-level wire, which take a fifth of the cycle.
set output_delay_max [expr {0.20 * $clk_period}]

# An output holds its value until 50 ps after the edge, because that is the
# earliest change that the receiving unit's own minimum input delay allows.
# The negative value turns the allowance into a hold requirement.
set output_delay_min [expr {-0.02 * $clk_period}]

# The flops on both sides of a port hang from the block's one clock tree, so
# the port delays are referred to the clock at one of this design's own
# flops. Once a unit's tree is built in layout, a neighbour's launch and
# capture then come one insertion delay after the edge, at each corner,
# as its own flops do. With ideal clocks the reference adds nothing.
set data_inputs [all_inputs -no_clocks]
set clock_ref   [lindex [all_registers -clock_pins] 0]

set_input_delay  -clock clk -reference_pin $clock_ref -max $input_delay_max  $data_inputs
set_input_delay  -clock clk -reference_pin $clock_ref -min $input_delay_min  $data_inputs
set_output_delay -clock clk -reference_pin $clock_ref -max $output_delay_max [all_outputs]
set_output_delay -clock clk -reference_pin $clock_ref -min $output_delay_min [all_outputs]

# ----------------------------------------------------------------------------
# Port drive and load
# ----------------------------------------------------------------------------

# Every data input is driven by a neighbour's two-drive buffer, and every
# output drives the wire and inputs of its receiver, taken as 3.898 fF as in
# the mapping of make synth
set port_driving_cell BUFx2_ASAP7_75t_R
set port_load         3.898

set_driving_cell -lib_cell $port_driving_cell -pin Y $data_inputs
set_load         $port_load [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

# At the block's top the reset input is asynchronous and reaches only the
# reset synchronizer, whose flops retime its release. A unit placed alone gets
# that synchronizer's output as its reset, so its reset port keeps the input
# delays above and its release is timed at every reset pin.
if {[current_design] in {dpf_build dpf_top}} {
  set_false_path -from [get_ports rst_ni]
}

# Before placement the synchronized reset is one unbuffered net to every
# reset pin, so its recovery and removal times mean nothing yet. The
# synthesis timing run sets DPF_TIME_DATA_ONLY to time data pins only, and
# the layout flow, which buffers the reset tree, keeps these checks.
if {[info exists ::env(DPF_TIME_DATA_ONLY)] && $::env(DPF_TIME_DATA_ONLY)} {
  set ::sta_recovery_removal_checks_enabled 0
}
