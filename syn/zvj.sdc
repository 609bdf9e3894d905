set clk_period 2272

# A submodule run without flops has no clock port, so its clock is virtual.
set clock_port [get_ports -quiet i_clk]
if {[llength $clock_port]} {
  create_clock -name i_clk -period $clk_period $clock_port
} else {
  create_clock -name i_clk -period $clk_period
}

# Jitter of the 440 MHz multiplier, and skew before the clock tree exists.
# Hold is checked between flops on the same edge, where jitter cancels and
# the skew of the built tree is in the propagated clock, so hold keeps only
# 10 ps for variation that the two corners do not model.
set_clock_uncertainty -setup 40 [get_clocks i_clk]
set_clock_uncertainty -hold 10 [get_clocks i_clk]

# IO BUDGET
# Logic outside the block is given 20 % of the cycle on each side at most.
# The flops that launch our inputs and capture our outputs sit on the same
# clock tree as ours, so every port delay is taken from the clock pin of one
# of our own flops: after clock tree synthesis it then includes the same
# insertion delay as the flops it meets, before it the pin sees the ideal
# edge. Without the reference an input would be timed against the ideal edge
# and look early by the whole insertion delay. A run without flops has no
# clock tree, and its ports take the ideal edge.
#
# At least, a port changes io_delay_min after that clock pin: one
# clock-to-output of a library flop at the fast corner, 32 to 49 ps for the
# DFFHQN sizes into 0.7 to 1.4 fF, taken as 2 % of the cycle. Every run
# states this one number on both sides of a port. An input is timed as
# changing no earlier, and an output is checked to change no earlier (a
# negative minimum output delay), so that a cut between two runs is checked
# for hold on both sides against the same promise, and the top's ports
# promise the same to the logic around the block. The hold uncertainty is
# charged on both sides, so a flop that drives an output port directly gets
# hold buffers.
set io_delay_max [expr {0.2 * $clk_period}]
set io_delay_min [expr {0.02 * $clk_period}]
set io_ref [lindex [all_registers -edge_triggered -clock_pins] 0]
set io_ref_args {}
if {[llength $io_ref]} {
  set io_ref_args [list -reference_pin $io_ref]
}

set inputs [all_inputs -no_clocks]
set_input_delay -max $io_delay_max -clock i_clk {*}$io_ref_args $inputs
set_input_delay -min $io_delay_min -clock i_clk {*}$io_ref_args $inputs
set_output_delay -max $io_delay_max -clock i_clk {*}$io_ref_args [all_outputs]
set_output_delay -min [expr {-$io_delay_min}] -clock i_clk {*}$io_ref_args [all_outputs]
set_input_transition 20 $inputs

# RESET
# The synchronous reset fans out to every control flop and stays unbuffered
# until placement, where its tree is built, so its delay before then means
# nothing. syn/reset_timing.tcl removes this path before clock tree synthesis.
# A submodule run may have no reset port.
set reset [get_ports -quiet i_rst_n]
if {[llength $reset]} {
  set_false_path -from $reset
}
