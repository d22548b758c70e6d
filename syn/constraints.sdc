set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# port budgets
# 30% of the cycle is spent outside the block at the slow end. at the fast end the
# neighbour launches no earlier than 20 ps after the edge and needs 20 ps of hold.
set io_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$clk_period * 0.3}] -clock clk $io_inputs
set_input_delay -min 20 -clock clk $io_inputs
set_output_delay -max [expr {$clk_period * 0.3}] -clock clk [all_outputs]
set_output_delay -min -20 -clock clk [all_outputs]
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
