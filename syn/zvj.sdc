set clk_period 2272

create_clock -name i_clk -period $clk_period [get_ports i_clk]

# IO BUDGET
# Logic outside the block is given 20 % of the cycle on each side. Lanes are
# launched by deserializer flops and the GT frame is captured by host flops,
# and the budget covers the wire between them. With a single unit as top the
# same budget applies to its ports, which is pessimistic for ports driven by
# the output flops of a neighbouring unit.
set io_delay [expr {0.2 * $clk_period}]

set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "i_rst_n"} {
    lappend data_inputs $port
  }
}
set_input_delay $io_delay -clock i_clk $data_inputs
set_output_delay $io_delay -clock i_clk [all_outputs]

# RESET
# The synchronous reset fans out to every control flop and stays unbuffered
# until placement, where its tree is built. Its delay before then is not
# representative, and it is timed again after placement.
set_false_path -from [get_ports i_rst_n]
