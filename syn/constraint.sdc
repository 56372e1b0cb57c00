# =============================================================================
# constraint.sdc
# Clock and port delays at 575 MHz
# =============================================================================

# ASAP7 times are in picoseconds.
set clk_period      1739
set in_delay_max     520
set in_delay_min      50
set launch_latency   100
set out_delay_max    520
set out_delay_min    -20
set cfg_delay_max    200
set check_insertion  350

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

# A unit's inputs are driven by registers of other units on the same clock
# tree, which change no earlier than that tree's insertion delay after the
# edge. The minimum input delay therefore adds launch_latency, the smallest
# insertion delay at the fast corner of the unit layouts (kun_policy, 101 ps),
# so hold repair does not pad every port register against a launch at the
# ideal edge. The 520 ps maximum is a budget for the whole launching path, so
# it is not raised.
#
# A unit whose registers all hang on the checking clock in the whole design
# and whose own tree is deep takes the checking tree's bound instead
# (LAUNCH_LATENCY=350 on the make command line), because the registers that
# launch its inputs hang on that same tree.
if {[info exists ::env(LAUNCH_LATENCY)]} {
  set launch_latency $::env(LAUNCH_LATENCY)
}
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]

set_input_delay  -clock clk -max $in_delay_max  $data_inputs
set_input_delay  -clock clk -min [expr {$in_delay_min + $launch_latency}] $data_inputs
set_output_delay -clock clk -max $out_delay_max [all_outputs]
set_output_delay -clock clk -min $out_delay_min [all_outputs]

# cfg_i is the configuration register of kun_control, which reaches every
# unit without logic, so its maximum delay is that register's clock-to-output
# and route rather than the budget of a launching path with logic.
set cfg_inputs [get_ports -quiet cfg_i*]
if {[llength $cfg_inputs]} {
  set_input_delay -clock clk -max $cfg_delay_max $cfg_inputs
}

# The whole design's reset input asserts asynchronously and its release is
# retimed by the reset synchronizer, so only the synchronizer's output is
# timed. A unit's rst_ni is that output, launched by the synchronizer's
# register, so there it is timed like a data input and the recovery and
# removal checks of the unit's flops apply.
set_input_delay  -clock clk -max $in_delay_max  [get_ports rst_ni]
set_input_delay  -clock clk -min [expr {$in_delay_min + $launch_latency}] [get_ports rst_ni]
if {$::env(DESIGN_NAME) eq "kun_dcls_top"} {
  set_false_path -from [get_ports rst_ni]
}

# -----------------------------------------------------------------------------
# Checking clock of a unit run
# -----------------------------------------------------------------------------

# In the whole design the checking clock is the main clock after its gate, so
# its registers and the registers that launch the unit's inputs hang on one
# tree. A unit run builds the checking tree alone from clk_check_i, so its
# whole insertion delay counts against the 150 ps minimum input delay, and hold
# repair pads every port register of that tree. For hold and removal checks at
# the checking registers the ports are therefore launched 50 ps plus
# check_insertion after the checking clock's edge, which bounds the insertion
# delay the unit's checking tree can take before hold repair adds buffers.
# Setup checks and the checks at clk_i registers keep the clk input delays.
if {[llength $check_clock]} {
  set port_inputs [all_inputs -no_clocks]
  set_input_delay -clock clk_check -min [expr {$in_delay_min + $check_insertion}] -add_delay \
    $port_inputs
  set_false_path -hold -from [get_clocks clk] -through $port_inputs -to [get_clocks clk_check]
}

# The registers that take a unit's outputs hang in the whole design on the
# tree of the registers that launch them, so the insertion delay of a
# checking register's launch is matched at the capture. A unit run builds the
# checking tree alone and would count its whole insertion against the output
# budget. Paths from checking registers to the ports are therefore checked
# against the output budget less check_insertion, and not against clk.
if {[llength $check_clock]} {
  set port_outputs [all_outputs]
  set_output_delay -clock clk_check -max [expr {$out_delay_max - $check_insertion}] -add_delay \
    $port_outputs
  set_output_delay -clock clk_check -min $out_delay_min -add_delay $port_outputs
  set_false_path -setup -from [get_clocks clk_check] -through $port_outputs -to [get_clocks clk]
}
