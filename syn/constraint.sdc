# =============================================================================
# constraint.sdc
# Clock and port delays at 575 MHz
# =============================================================================

# ASAP7 times are in picoseconds.
set clk_period      1739
set in_delay_max     520
set in_delay_min      50
set out_delay_max    520
set out_delay_min    -20

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

create_clock -name clk -period $clk_period [get_ports clk_i]

# Ingress and io run their lockstep registers on the gated checking clock.
# Synthesized alone, such a unit takes that clock on its own port, which is
# given the same period so its registers are timed.
set check_clock [get_ports -quiet clk_check_i]
if {[llength $check_clock]} {
  create_clock -name clk_check -period $clk_period $check_clock
}

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]

set_input_delay  -clock clk -max $in_delay_max  $data_inputs
set_input_delay  -clock clk -min $in_delay_min  $data_inputs
set_output_delay -clock clk -max $out_delay_max [all_outputs]
set_output_delay -clock clk -min $out_delay_min [all_outputs]

# The reset input asserts asynchronously and its release is retimed by the
# reset synchronizer, so only the synchronizer's own output is timed.
set_input_delay  -clock clk -max $in_delay_max  [get_ports rst_ni]
set_input_delay  -clock clk -min $in_delay_min  [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
