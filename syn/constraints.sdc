set clk_period 2222

# CLOCK
create_clock -name clk_i -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk_i]
set hold_uncertainty 10
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk_i]

# PORT DELAYS
set in_ports [delete_from_list [all_inputs] [get_ports clk_i]]
set out_ports [all_outputs]

# The registers on the far side of every port hang on the same clock tree as
# this design's own, so each port delay is launched or captured at the clock
# pin of one of our registers. After the clock tree is built, a port path then
# sees the insertion delay at both ends and hold is checked against skew, as
# inside the block. Before the tree the clock is ideal and nothing changes.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set port_clock [list -clock clk_i]
if {$reference ne ""} {
  lappend port_clock -reference_pin $reference
}

# Inside zam_top a port of one unit faces a register of the next, and hold
# across that boundary is checked by neither run unless both use the same
# figure. Every input is taken to change 25 ps after the clock, under the
# fastest clock-to-output of a flop of the library at BC (27.1 ps, DFFHQNx1
# unloaded), and every output is held to the same 25 ps. The output check adds
# the hold uncertainty on its own, so the output delay leaves it out.
set hold_launch 25

set_input_delay -max [expr {0.30 * $clk_period}] {*}$port_clock $in_ports
set_input_delay -min $hold_launch {*}$port_clock $in_ports
set_output_delay -max [expr {0.30 * $clk_period}] {*}$port_clock $out_ports
set_output_delay -min [expr {$hold_uncertainty - $hold_launch}] {*}$port_clock $out_ports

# PORT DRIVE AND LOAD
# The reset input gets no driving cell, because before placement its net to
# every flop is unbuffered and a single buffer would dominate its timing.
set data_ports [delete_from_list $in_ports [get_ports rst_ni]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_ports
set_load 2.0 $out_ports

# EXCEPTIONS
# None. Every input and output is a synchronous single-cycle transfer on clk_i.
