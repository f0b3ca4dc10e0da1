set clk_period 2563

# the port budgets of syn/pnr.sdc, where their reasons are given
set port_budget 800
set ready_budget 1400
set reset_budget 300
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
set ready_inputs [get_ports -quiet {i_llr_ready i_fd_ready}]
set ready_outputs [get_ports -quiet {o_llr_ready o_fd_ready}]
set reset_outputs [get_ports -quiet o_dp_rst_n]

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
if {[llength $ready_inputs] > 0} {
  set_input_delay -max $ready_budget -clock clk $ready_inputs
}
if {[llength $ready_outputs] > 0} {
  set_output_delay -max [expr {$clk_period - $ready_budget}] -clock clk $ready_outputs
}
if {[llength $reset_outputs] > 0} {
  set_output_delay -max [expr {$clk_period - $reset_budget}] -clock clk $reset_outputs
}
set_driving_cell -lib_cell $port_driver -pin Y $data_inputs
set_load $port_load [all_outputs]
