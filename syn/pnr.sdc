set clk_period 2563

# A path between two units is split at the port. The driving unit reaches its output within
# port_budget of the clock and the receiving unit has the rest of the period, so the output
# delay of one side and the input delay of the other add up to the period. Unit outputs leave
# a flop or a few gates (767 ps at most before placement, 537 ps but for zk_rs's
# o_byte_ready), while an input can feed up to 1.5 ns of logic, so the driving side gets
# less than a third.
set port_budget 800
set input_delay_max $port_budget
set output_delay_max [expr {$clk_period - $port_budget}]

# A ready that depends on the incoming valid or tag in the same cycle (zk_vit's o_llr_ready,
# zk_chest's o_fd_ready) continues a path that entered the unit at port_budget, so the ready
# outputs of these names and the inputs they drive at the top (i_llr_ready, i_fd_ready) are
# split at ready_budget instead. The pair still adds up where such a ready is registered
# (zk_pilot's o_fd_ready into zk_fft).
set ready_budget 1400
set ready_inputs [get_ports -quiet {i_llr_ready i_fd_ready}]
set ready_outputs [get_ports -quiet {o_llr_ready o_fd_ready}]

# The two resets leave a flop (the top's synchronizer, zk_regs's DP_RESET flop) and reach
# outputs of several units through a gate or two, which are held to port_budget, so they
# arrive within 300 ps. In zk_fdi that path (i_rst_n to o_tbus_rsp) took 471 ps after
# global routing, over the 450 ps that this leaves it.
set reset_budget 300
set reset_inputs [get_ports -quiet {i_rst_n i_dp_rst_n}]
set reset_outputs [get_ports -quiet o_dp_rst_n]

# each port is driven by a neighbouring unit's buffer and loaded with about one input pin
# and 25 um of wire (0.17 fF/um in the platform's RC)
set port_driver BUFx2_ASAP7_75t_R
set port_load 5

# the clocks of this block and of a neighbouring unit can differ by this much at a port
set block_skew 40

# An input can change no sooner than a neighbouring flop's clock-to-output at BC (about
# 35 ps) plus a short wire, less the skew between the two blocks. A receiving flop's hold
# is taken as zero, so an output must hold for the skew.
set input_delay_min [expr {50 - $block_skew}]
set output_delay_min [expr {-$block_skew}]

create_clock -name clk -period $clk_period [get_ports i_clk]

# Setup allows for the jitter of the clock source and the skew to a neighbouring block.
# Hold is checked on one clock edge, so jitter drops out, and the propagated clock already
# gives the skew inside the block. The hold figure stands for on-chip variation between two
# branches of the tree. The skew to a neighbour is in the port delays above.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# The neighbouring units hang on the same clock tree as this block's flops, so the port
# delays are taken from the clock at one of this block's own flop clock pins (the first by
# name, so that every step of the flow picks the same one). Before clock tree synthesis
# that is the ideal clock; after it, the propagated clock of that pin at each corner.
# Without a netlist (a step that reads this file before synthesis) the delays refer to
# the clock port.
set ref_pin ""
set ref_name ""
foreach pin [all_registers -clock_pins] {
  set name [get_full_name $pin]
  if {$ref_name eq "" || [string compare $name $ref_name] < 0} {
    set ref_name $name
    set ref_pin $pin
  }
}
set ref_opt {}
if {$ref_pin ne ""} {
  set ref_opt [list -reference_pin $ref_pin]
}

# i_rst_n comes from the reset synchronizer on i_clk and i_dp_rst_n from a zk_regs flop, so
# both are timed as data inputs, once the flow has buffered them
set_input_delay -max $input_delay_max -clock clk {*}$ref_opt [all_inputs -no_clocks]
set_input_delay -min $input_delay_min -clock clk {*}$ref_opt [all_inputs -no_clocks]
set_output_delay -max $output_delay_max -clock clk {*}$ref_opt [all_outputs]
set_output_delay -min $output_delay_min -clock clk {*}$ref_opt [all_outputs]
if {[llength $ready_inputs] > 0} {
  set_input_delay -max $ready_budget -clock clk {*}$ref_opt $ready_inputs
}
if {[llength $ready_outputs] > 0} {
  set_output_delay -max [expr {$clk_period - $ready_budget}] -clock clk {*}$ref_opt $ready_outputs
}
if {[llength $reset_inputs] > 0} {
  set_input_delay -max $reset_budget -clock clk {*}$ref_opt $reset_inputs
}
if {[llength $reset_outputs] > 0} {
  set_output_delay -max [expr {$clk_period - $reset_budget}] -clock clk {*}$ref_opt $reset_outputs
}
set_driving_cell -lib_cell $port_driver -pin Y [all_inputs -no_clocks]
set_load $port_load [all_outputs]
