set clk_period 2563

# the port budget of syn/pnr.sdc: the two sides of a path between units add up to the period
set port_budget 800
set input_delay_max $port_budget
set input_delay_min 0
set output_delay_max [expr {$clk_period - $port_budget}]
set output_delay_min 0
set port_driver BUFx2_ASAP7_75t_R
set port_load 5

create_clock -name clk -period $clk_period [get_ports i_clk]

# both resets are left untimed because they are unbuffered before placement
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ni {i_rst_n i_dp_rst_n}} {
    lappend data_inputs $port
  }
}

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
set_driving_cell -lib_cell $port_driver -pin Y $data_inputs
set_load $port_load [all_outputs]
