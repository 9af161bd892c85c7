source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_1_floorplan.odb 2_1_floorplan.sdc

# DATA ENDPOINTS
# Recovery checks on the unbuffered reset tree are left out before placement.
proc data_endpoints { } {
  set ends [all_outputs]
  foreach pin [all_registers -data_pins] {
    if { ![regexp {/(RESETN|SETN)$} [get_full_name $pin]] } {
      lappend ends $pin
    }
  }
  foreach pin [get_pins -quiet -of_objects [get_cells -quiet -filter "ref_name =~ fake*" *] \
    -filter "direction == input"] {
    lappend ends $pin
  }
  return $ends
}

proc report_corner { label } {
  set ends [data_endpoints]
  puts "== $label"
  report_wns
  report_tns

  puts "failing endpoints"
  report_checks -path_delay max -corner WC -to $ends -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max 0 -format end

  puts "worst path"
  report_checks -path_delay max -corner WC -to $ends -fields {fanout} -digits 1

  puts "worst register path"
  report_checks -path_delay max -corner WC -fields {fanout} -digits 1 \
    -from [all_registers -clock_pins] -to [all_registers -data_pins]
}

# AS FLOORPLANNED
report_corner "floorplan"

# AFTER BUFFERING
# The floorplan netlist is not buffered yet, so a wide fanout from one small
# driver shows as a path of several nanoseconds. Without placement
# repair_design inserts no buffers, so repair_timing with buffering and
# cloning is run instead to give a second, wire-free estimate.
set_dont_use $::env(DONT_USE_CELLS)
repair_design
repair_timing -setup -repair_tns 100 -skip_last_gasp
report_corner "floorplan with repair_timing"
