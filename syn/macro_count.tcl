set top $::env(SGR_TOP)
set build $::env(SGR_BUILD)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set out build/macros/${top}_${build}
file mkdir build/macros

# ELABORATE
# The macros come in as black boxes from their Liberty views, and the design
# is flattened so that every wrapper instance is counted once per use.
set libs [lsort [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]]
yosys read_liberty -lib {*}$libs
yosys read_slang -D SYNTHESIS -f rtl/sgr_$build.f --top $top
yosys hierarchy -top $top
yosys flatten

# COUNT PER KIND
set total 0
set report [open $out.txt w]
foreach lib $libs {
  set kind [file rootname [file tail $lib]]
  yosys tee -q -o $out.select select -count t:$kind
  set file [open $out.select]
  set text [read $file]
  close $file
  if { ![regexp {(\d+) objects} $text -> count] } {
    error "no count for $kind"
  }
  if { $count > 0 } {
    puts $report [format "%-20s %5d" $kind $count]
    incr total $count
  }
}
puts $report [format "%-20s %5d" total $total]
close $report
file delete $out.select

# MACRO-ONLY NETLIST
# Every other cell, memory and process is removed. What is left, the macros
# and the nets between them, lets a floorplan be tried before synthesis.
yosys setattr -set keep 1 t:fake*
yosys delete c:* t:fake* %d
yosys delete m:* p:*
yosys opt_clean
yosys write_verilog -noattr $out.v
