read_db $::env(RESULTS_DIR)/2_2_floorplan_macro.odb

set block [ord::get_db_block]
set dbu [expr {double([$block getDbUnitsPerMicron])}]
set die [$block getDieArea]
set core [$block getCoreArea]
puts [format "die %.1f x %.1f um, core %.1f x %.1f um" [expr {[$die dx] / $dbu}] \
  [expr {[$die dy] / $dbu}] [expr {[$core dx] / $dbu}] [expr {[$core dy] / $dbu}]]

# MACRO STATUS
set boxes {}
set unplaced 0
set outside 0
set macro_area 0.0
array set kinds {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getType] ne "BLOCK" } {
    continue
  }
  set kind [[$inst getMaster] getName]
  if { ![info exists kinds($kind)] } {
    set kinds($kind) 0
  }
  incr kinds($kind)
  if { [$inst getPlacementStatus] in {NONE UNPLACED} } {
    incr unplaced
    continue
  }
  set box [$inst getBBox]
  set macro_area [expr {$macro_area + [$box getDX] * [$box getDY] / $dbu / $dbu}]
  if { [$box xMin] < [$core xMin] || [$box yMin] < [$core yMin] \
    || [$box xMax] > [$core xMax] || [$box yMax] > [$core yMax] } {
    incr outside
  }
  lappend boxes [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
}

# OVERLAPS
set overlaps 0
set count [llength $boxes]
for {set i 0} {$i < $count} {incr i} {
  lassign [lindex $boxes $i] ax0 ay0 ax1 ay1
  for {set j [expr {$i + 1}]} {$j < $count} {incr j} {
    lassign [lindex $boxes $j] bx0 by0 bx1 by1
    if { $ax0 < $bx1 && $bx0 < $ax1 && $ay0 < $by1 && $by0 < $ay1 } {
      incr overlaps
    }
  }
}

foreach kind [lsort [array names kinds]] {
  puts [format "%-20s %5d" $kind $kinds($kind)]
}
set total [expr {$count + $unplaced}]
puts [format "macros %d, placed %d, unplaced %d, outside the core %d, overlapping pairs %d" \
  $total $count $unplaced $outside $overlaps]
puts [format "macro area %.0f um2, %.1f%% of the core" $macro_area \
  [expr {100.0 * $macro_area * $dbu * $dbu / ([$core dx] * double([$core dy]))}]]
