set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# port budgets
# 30% of the cycle is spent outside the block at the slow end. at the fast end the
# neighbour launches no earlier than 20 ps after the edge and needs 20 ps of hold.
# the neighbours sit on the same clock tree, so port delays are taken from the clock
# at one register of this design. before clock tree synthesis that is the ideal edge,
# and after it the ports see the tree's own insertion delay at each corner.
set io_inputs [delete_from_list [all_inputs] [get_ports clk]]
set io_reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set_input_delay -max [expr {$clk_period * 0.3}] -clock clk -reference_pin $io_reference $io_inputs
set_input_delay -min 20 -clock clk -reference_pin $io_reference $io_inputs
set_output_delay -max [expr {$clk_period * 0.3}] -clock clk -reference_pin $io_reference [all_outputs]
set_output_delay -min -20 -clock clk -reference_pin $io_reference [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $io_inputs

# reset network
# rst_n is asynchronous and only reaches the synchroniser. rst_sync_n leaves the
# synchroniser on one unbuffered net to every reset pin in the design, so its delay
# means nothing until the reset tree is built after placement. paths from rst_n and
# through rst_sync_n are left untimed here, and the buffered reset tree needs its own
# recovery and removal check. a unit synthesized alone has no synchroniser, and its
# rst_n port already stands for the synchronised reset.
set_false_path -from [get_ports rst_n]
set rst_sync_net [get_nets -quiet rst_sync_n]
if {[llength $rst_sync_net] > 0} {
  set_false_path -through [get_pins -of_objects $rst_sync_net]
}
