set clk_period 2563

# a fifth of the period on each side of a port for the neighbouring unit's logic and wire,
# the budget of syn/constraints.sdc
set input_delay_max 513
set output_delay_max 513

# an input can change no sooner than a neighbouring flop's clock-to-output at BC
# (about 35 ps) plus a short wire, and a receiving flop's hold is taken as zero
set input_delay_min 50
set output_delay_min 0

create_clock -name clk -period $clk_period [get_ports i_clk]

# jitter of the clock source and the skew between this block's clock tree and a neighbour's,
# for setup and hold alike
set_clock_uncertainty 50 [get_clocks clk]

# i_rst_n comes from the reset synchronizer on i_clk and i_dp_rst_n from a zk_regs flop, so
# both are timed as data inputs, once the flow has buffered them
set_input_delay -max $input_delay_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_delay_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
