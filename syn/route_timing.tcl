source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# PARASITICS
# The flow writes a SPEF only where the platform has extraction rules.
# Without one the slack comes from placement estimates, and the log says so.
set spef $::env(RESULTS_DIR)/6_final.spef
if { [file exists $spef] } {
  read_spef $spef
  puts "parasitics: extracted ($spef)"
} else {
  estimate_parasitics -placement
  puts "parasitics: placement estimate, no SPEF"
}

# DIE AND CORE
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
foreach {label box} [list die [$block getDieArea] core [$block getCoreArea]] {
  puts [format "%s %.1f x %.1f um" $label [expr {[$box dx] / double($dbu)}] \
    [expr {[$box dy] / double($dbu)}]]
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

# SLACK PER CORNER
puts "== route timing"
foreach corner {WC BC} {
  foreach {kind check} {max setup min hold} {
    set worst [worst_of [find_timing_paths -path_delay $kind -corner $corner -group_path_count 1]]
    if { $worst eq "" } {
      puts [format "%-2s %-5s unconstrained" $corner $check]
      continue
    }
    # Path objects live only until the next search, so the worst path is read first.
    set slack [expr {[$worst slack] * 1e12}]
    set end [get_full_name [$worst pin]]
    set failing [find_timing_paths -path_delay $kind -corner $corner -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1]
    puts [format "%-2s %-5s slack %8.1f ps  failing %6d  %s" $corner $check $slack \
      [llength $failing] $end]
  }
}

# WORST PATHS
report_checks -path_delay max -corner WC -fields {fanout} -digits 1
report_checks -path_delay min -corner BC -fields {fanout} -digits 1
