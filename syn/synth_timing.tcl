source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# ENDPOINTS
# Only register data pins, macro inputs and output ports are timed. Resets
# are not buffered before placement, so their recovery checks mean nothing yet.
set register_pins [all_registers -data_pins]
set macro_pins [get_pins -quiet -of_objects [get_cells -quiet -filter "ref_name =~ fake*" *] \
  -filter "direction == input"]
set data_pins [concat $register_pins $macro_pins]

set units {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  if { [regexp {^(u_[a-z0-9_]+)\.} $name -> unit] && [lsearch -exact $units $unit] < 0 } {
    lappend units $unit
  }
}
set units [lsort $units]

proc endpoints_of { unit pins } {
  set result {}
  foreach pin $pins {
    if { [string match "$unit.*" [get_full_name $pin]] } {
      lappend result $pin
    }
  }
  return $result
}

proc path_line { label ends corner kind } {
  if { [llength $ends] == 0 } {
    puts [format "%-16s %-4s no endpoints" $label $kind]
    return
  }
  set worst [find_timing_paths -path_delay $kind -corner $corner -to $ends -group_path_count 1]
  set failing [find_timing_paths -path_delay $kind -corner $corner -to $ends -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1]
  if { [llength $worst] == 0 } {
    puts [format "%-16s %-4s unconstrained" $label $kind]
    return
  }
  set path [lindex $worst 0]
  puts [format "%-16s %-4s slack %8.1f  failing %6d  %s -> %s" $label $kind \
    [get_property $path slack] [llength $failing] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# SUMMARY
puts "== summary"
puts "setup at the slow corner (WC), hold at the fast corner (BC), ideal clocks, no wires"
foreach unit $units {
  set ends [endpoints_of $unit $data_pins]
  path_line $unit $ends WC max
  path_line $unit $ends BC min
}
set outputs [all_outputs]
path_line outputs $outputs WC max
path_line outputs $outputs BC min

# WORST PATHS
foreach unit $units {
  set ends [endpoints_of $unit $data_pins]
  if { [llength $ends] == 0 } {
    continue
  }
  puts "== $unit"
  report_checks -path_delay max -corner WC -to $ends -fields {fanout} -digits 1
}
puts "== outputs"
report_checks -path_delay max -corner WC -to $outputs -fields {fanout} -digits 1
