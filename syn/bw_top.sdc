# Broadway-CS timing constraints
# Times are in picoseconds, the unit of the ASAP7 libraries.

# Sample clock, 425 MHz
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk]

# Port budgets: a fifth of the period outside the block at most, and a short
# clock-to-output of the neighbouring register at least
set input_max [expr {0.2 * $clock_period}]
set input_min 40
set output_max [expr {0.2 * $clock_period}]
set output_min -20

# Give every input but the clock, resets included, both delays
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Fan-out limit on every data net, so that synthesis buffers wide nets
# itself instead of leaving them to layout
set_max_fanout 16 [current_design]

# Leave the reset inputs untimed. The block's rst_n is asynchronous to clk
# and reaches only the asynchronous controls of the two-flop synchronizer,
# which retimes its release. A unit laid out alone has rst, which in the
# block comes from that synchronizer, and the block's layout times that net
# from register to register.
set reset_ports [get_ports -quiet {rst_n rst}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
