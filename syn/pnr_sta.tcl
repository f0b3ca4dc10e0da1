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
