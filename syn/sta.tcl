# setup timing of one synthesized unit at the slow corner
# environment: TOP, NETLIST, SDC, LIBS, OUT (report prefix)
foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

proc path_group {name} {
  regsub -all {\[[0-9]+\]} $name {} name
  regsub {\$_[A-Z0-9_]+_$} $name {} name
  return $name
}

# largest single stage of a path, to tell an unbuffered high-fanout net from deep logic
proc worst_stage {path} {
  set worst_delay 0
  set worst_fanout 0
  set previous ""
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    set arrival [get_property $point arrival]
    if {$previous ne "" && [get_property $pin direction] eq "output"} {
      set delay [expr {$arrival - $previous}]
      if {$delay > $worst_delay} {
        set worst_delay $delay
        set net [get_nets -quiet -of_objects $pin]
        set worst_fanout [expr {$net eq "" ? 0 : [llength [get_pins -quiet -of_objects $net -filter "direction == input"]]}]
      }
    }
    set previous $arrival
  }
  return [list [format %.1f $worst_delay] $worst_fanout]
}

set out $::env(OUT)
set paths [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack]
set summary [open $out.summary w]
if {[llength $paths] == 0} {
  puts $summary "none - - -"
} else {
  set path [lindex $paths 0]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  set slack [get_property $path slack]
  puts $summary "path $start $end [format %.1f $slack]"
  puts $summary "stage [worst_stage $path]"
}
puts $summary "tns [format %.1f [total_negative_slack -max]]"

# port figures against the budget: the latest register-to-output arrival, the worst
# input-to-register slack and the worst path straight from an input to an output
proc path_arrival {path} {
  return [get_property [lindex [get_property $path points] end] arrival]
}

proc port_line {summary key paths measure} {
  if {[llength $paths] == 0} {
    puts $summary "$key none"
    return
  }
  set worst [lindex $paths 0]
  if {$measure eq "arrival"} {
    foreach path $paths {
      if {[path_arrival $path] > [path_arrival $worst]} {
        set worst $path
      }
    }
  }
  puts $summary "$key [get_full_name [get_property $worst startpoint]] [get_full_name [get_property $worst endpoint]]\
 [format %.1f [path_arrival $worst]] [format %.1f [get_property $worst slack]]"
}

set inputs [all_inputs -no_clocks]
set registers [all_registers -clock_pins]
port_line $summary port_out [find_timing_paths -path_delay max -from $registers -to [all_outputs] \
  -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack] arrival
port_line $summary port_in [find_timing_paths -path_delay max -from $inputs -to [all_registers -data_pins] \
  -group_path_count 1 -sort_by_slack] slack
port_line $summary port_through [find_timing_paths -path_delay max -from $inputs -to [all_outputs] \
  -group_path_count 1 -sort_by_slack] slack

# failing endpoints, grouped by register or port with the bit indices removed
set failing [find_timing_paths -path_delay max -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
puts $summary "failing_endpoints [llength $failing]"
close $summary

set groups [open $out.groups w]
set seen [dict create]
foreach path $failing {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  set key "[path_group $start] [path_group $end]"
  if {[dict exists $seen $key]} {
    dict incr seen $key
    continue
  }
  dict set seen $key 1
  lappend firsts [list $key $start $end [get_property $path slack] \
    [get_property $path startpoint] [get_property $path endpoint] [worst_stage $path]]
}
foreach first [expr {[info exists firsts] ? $firsts : {}}] {
  lassign $first key start end slack from to stage
  puts $groups "[format %.1f $slack] [dict get $seen $key] $start $end $stage"
}
close $groups

report_checks -path_delay max -format full -fields {fanout cap slew input_pins} -digits 1 > $out.worst.rpt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -unique_paths_to_endpoint -format end -digits 1 > $out.endpoints.rpt
set count 0
foreach first [expr {[info exists firsts] ? $firsts : {}}] {
  if {[incr count] > 25} {
    break
  }
  lassign $first key start end slack from to
  report_checks -path_delay max -from $from -to $to -format full -fields {fanout cap slew} -digits 1 >> $out.failing.rpt
}
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops > $out.check.rpt
exit
