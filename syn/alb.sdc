# =============================================================================
# alb.sdc : timing constraints of alb_top
# =============================================================================

# =============================================================================
# Clock
# =============================================================================

# Synthesis may aim at a shorter period to keep margin at 64 MHz
set clock_period   [expr {[info exists ::env(ALB_SYNTH_PERIOD)] ? $::env(ALB_SYNTH_PERIOD) : 15.625}]
set clock_margin   0.30
set clock_slew     0.15

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty $clock_margin [get_clocks clk]
set_clock_transition  $clock_slew   [get_clocks clk]

# =============================================================================
# Ports
# =============================================================================

# A unit's input minimum must not exceed minus the output minimum of the
# unit that drives it, because the units are laid out one by one and each
# is held only to its own budget.
set input_max      6.0
set input_min      0.5
set output_max     6.0
set output_min    -0.5
set input_slew     0.20
set output_load    0.02

set async_inputs   [get_ports -quiet {enc_a_i enc_b_i enc_index_i}]
set data_inputs    {}
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name ni {clk_i rst_ni enc_a_i enc_b_i enc_index_i}} {
    lappend data_inputs $port
  }
}

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_input_delay  -max $input_max  -clock clk [get_ports rst_ni]
set_input_delay  -min $input_min  -clock clk [get_ports rst_ni]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_input_transition $input_slew  [all_inputs]
set_load             $output_load [all_outputs]

# =============================================================================
# Exceptions
# =============================================================================

# The encoder inputs are asynchronous and enter through alb_sync. A unit
# laid out alone may have none of them.
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}

# The reset net has no buffer tree before placement, so it is timed only
# after placement, where the layout flow sets ALB_TIME_RESET to 1.
if {![info exists ::env(ALB_TIME_RESET)] || $::env(ALB_TIME_RESET) != 1} {
  set_false_path -from [get_ports rst_ni]
}
