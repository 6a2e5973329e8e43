# ============================================================================
# dpf.sdc : Clock and port timing of dpf_build, units of ps
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

set clock_period 2500.0

create_clock -name clk -period $clock_period [get_ports clk_i]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# Neighbouring blocks launch and capture within this share of the cycle
set input_delay_max  [expr {0.20 * $clock_period}]
set input_delay_min  [expr {0.02 * $clock_period}]
set output_delay_max [expr {0.20 * $clock_period}]
set output_delay_min [expr {0.02 * $clock_period}]

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max $input_delay_max  $data_inputs
set_input_delay  -clock clk -min $input_delay_min  $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

# The reset input is asynchronous and reaches only the reset synchronizer,
# whose flops retime its release.
set_false_path -from [get_ports rst_ni]

# Before placement the synchronized reset is one unbuffered net to every
# reset pin, so its recovery and removal times mean nothing yet. The
# synthesis timing run sets DPF_TIME_DATA_ONLY to time data pins only, and
# the layout flow, which buffers the reset tree, keeps these checks.
if {[info exists ::env(DPF_TIME_DATA_ONLY)] && $::env(DPF_TIME_DATA_ONLY)} {
  set ::sta_recovery_removal_checks_enabled 0
}
