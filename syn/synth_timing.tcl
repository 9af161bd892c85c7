source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# UNBUFFERED RESET
# The synchronized reset drives about 18,000 pins through one unbuffered gate,
# so its slew is hundreds of nanoseconds. The slew would otherwise reach every
# path through a gate that also takes the reset as data, so the synchronizer
# is left out of timing until placement buffers its tree.
set_disable_timing [get_cells u_rst_sync.*]

# ENDPOINTS
# Only register data pins, macro inputs and output ports are timed. Resets
# are not buffered before placement, so their recovery checks mean nothing yet.
set data_pins {}
foreach pin [all_registers -data_pins] {
  if { ![regexp {/(RESETN|SETN)$} [get_full_name $pin]] } {
    lappend data_pins $pin
  }
}
foreach pin [get_pins -quiet -of_objects [get_cells -quiet -filter "ref_name =~ fake*" *] \
  -filter "direction == input"] {
  lappend data_pins $pin
}

# STARTPOINTS
# The synchronized reset also feeds some logic as data, and with its tree not
# yet buffered a path from it shows tens of nanoseconds. Those paths are left
# out here and are timed after placement.
set start_pins [delete_from_list [all_inputs] [get_ports clk_i]]
foreach pin [all_registers -clock_pins] {
  if { ![string match "u_rst_sync.*" [get_full_name $pin]] } {
    lappend start_pins $pin
  }
}
foreach pin [get_pins -quiet -of_objects [get_cells -quiet -filter "ref_name =~ fake*" *] \
  -filter "direction == input"] {
  if { [regexp {/(clk|rclk)$} [get_full_name $pin]] } {
    lappend start_pins $pin
  }
}

# Cells are grouped by the instance under the top they sit in.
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

proc worst_of { paths } {
  set worst ""
  foreach path $paths {
    if { $worst eq "" || [$path slack] < [$worst slack] } {
      set worst $path
    }
  }
  return $worst
}

proc path_line { label ends corner kind } {
  if { [llength $ends] == 0 } {
    puts [format "%-16s %-4s no endpoints" $label $kind]
    return
  }
  global start_pins
  set worst [worst_of [find_timing_paths -path_delay $kind -corner $corner -from $start_pins \
    -to $ends -group_path_count 1]]
  if { $worst eq "" } {
    puts [format "%-16s %-4s unconstrained" $label $kind]
    return
  }
  # Path objects live only until the next search, so the worst path is read first.
  set slack [expr {[$worst slack] * 1e12}]
  set pins [[$worst path] pins]
  set start [get_full_name [lindex $pins end]]
  if { $start eq "clk_i" && [llength $pins] > 1 } {
    set start [get_full_name [lindex $pins end-1]]
  }
  set end [get_full_name [$worst pin]]
  set failing [find_timing_paths -path_delay $kind -corner $corner -from $start_pins -to $ends \
    -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1]
  puts [format "%-16s %-4s slack %8.1f ps  failing %6d  %s -> %s" $label $kind $slack \
    [llength $failing] $start $end]
}

# SUMMARY
puts "== summary"
puts "setup at the slow corner (WC), hold at the fast corner (BC), ideal clocks, no wires"
set all_ends [concat $data_pins [all_outputs]]
path_line all $all_ends WC max
path_line all $all_ends BC min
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
  report_checks -path_delay max -corner WC -from $start_pins -to $ends -fields {fanout} -digits 1
}
puts "== outputs"
report_checks -path_delay max -corner WC -from $start_pins -to $outputs -fields {fanout} -digits 1
puts "== all"
report_checks -path_delay max -corner WC -from $start_pins -to $all_ends -fields {fanout} -digits 1
report_checks -path_delay min -corner BC -from $start_pins -to $all_ends -fields {fanout} -digits 1
