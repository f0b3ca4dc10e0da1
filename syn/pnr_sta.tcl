# timing of the routed block at each corner, and its routed nets
# run through the flow's own make run, so its loader and corners apply; PNR_OUT is the report prefix
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set out $::env(PNR_OUT)
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "no extracted parasitics $spef"
}
set_propagated_clock [all_clocks]
read_spef $spef

set summary [open $out.sta w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -corner $corner -$delay]
    set tns [total_negative_slack -corner $corner -$delay]
    puts $summary "$check $corner [format %.1f $slack] [format %.1f $tns]"
    report_checks -scenes $corner -path_delay $delay -format full_clock_expanded \
      -fields {slew cap fanout} -digits 1 > $out.$corner.$check.rpt
  }
}

# The port budget as the tool applies it, at the setup corner: the worst path from a data
# input and to a data output, and one through each reset and ready port of the block.
set budget_ports {i_rst_n i_dp_rst_n o_dp_rst_n i_llr_ready i_fd_ready o_llr_ready o_fd_ready}
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ni $budget_ports} {
    lappend data_inputs $port
  }
}
set data_outputs {}
foreach port [all_outputs] {
  if {[get_full_name $port] ni $budget_ports} {
    lappend data_outputs $port
  }
}
set setup_corner [lindex $::env(CORNERS) 0]
set port_report $out.ports.rpt
report_checks -scenes $setup_corner -path_delay max -from $data_inputs -format full -digits 1 > $port_report
report_checks -scenes $setup_corner -path_delay max -to $data_outputs -format full -digits 1 >> $port_report
foreach name $budget_ports {
  set port [get_ports -quiet $name]
  if {$port eq ""} {
    continue
  }
  if {[get_property $port direction] eq "input"} {
    report_checks -scenes $setup_corner -path_delay max -from $port -format full -digits 1 >> $port_report
  } else {
    report_checks -scenes $setup_corner -path_delay max -to $port -format full -digits 1 >> $port_report
  }
}

# signal nets with two or more pins and no wire
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "nets $nets $unrouted [expr {[design_is_routed] ? 1 : 0}]"
close $summary
