set clk_period 2563
set input_delay_max 513
set input_delay_min 0
set output_delay_max 513
set output_delay_min 0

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
