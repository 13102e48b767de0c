# CLOCKS
set clk_period 2500

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Port budgets are measured from the partner's register clock, which sits on
# the same balanced tree as ours. They refer to a virtual clock, so synthesis
# does not credit the inputs with the estimated tree depth.
create_clock -name clk_io -period $clk_period

set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]

# PORT GROUPS
set resolve_ports [get_ports {resolve_valid_i* resolve_i*}]
set other_inputs [list]
foreach port [all_inputs -no_clocks] {
  set name [get_name $port]
  if {![string match resolve_* $name]} {
    lappend other_inputs $port
  }
}

# INPUT DELAYS
set_input_delay -clock clk_io -max 700 $resolve_ports
set_input_delay -clock clk_io -max 1200 $other_inputs
set_input_delay -clock clk_io -min 0 [all_inputs -no_clocks]

# OUTPUT DELAYS
set_output_delay -clock clk_io -max 1000 [all_outputs]
set_output_delay -clock clk_io -min 0 [all_outputs]

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]  ;# fF, about four buffer inputs

# EXCEPTIONS
# The reset is asserted asynchronously and released through the two-flop
# synchronizer, so the port itself carries no timed path.
set_false_path -from [get_ports rst_ni]

# Test mode is static in operation (test_en_i held low), so the scan bypass of
# the clock gates and the reset synchronizer carries no functional path.
set_case_analysis 0 [get_ports test_en_i]

# Synthesis leaves the synchronized reset as one unbuffered net on every clear
# pin, so its recovery checks are cut until placement has built the tree.
if {[info exists pre_placement] && $pre_placement} {
  set_false_path -to [all_registers -async_pins]
}
