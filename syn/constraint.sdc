current_design $::env(DESIGN_NAME)

# CLOCK
# ASAP7 Liberty times are in picoseconds. 2778 ps is 360 MHz.
set clk_period 2778
create_clock -name clk -period $clk_period [get_ports clk_i]

# PORT DELAYS
set in_max [expr {0.30 * $clk_period}]
set in_min [expr {0.05 * $clk_period}]
set out_max [expr {0.30 * $clk_period}]
set out_min [expr {0.00 * $clk_period}]

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

# UNIT PORTS
# A unit laid out alone takes its internal inputs from other units on the same
# clock tree, and drives its internal outputs into them. Their delays are
# therefore timed from one of its own register clock pins and carry that pin's
# clock latency once the tree is built, at launch for an input and at capture
# for an output. The tool keeps one reference pin per port, so the maximum
# delay moves with it. The block's own ports keep the block-level delays.
#
# The maximum delays of a net between units add up to one period, so that the
# two layouts together time it as the block does. An output driven straight
# from a flop gets 0.8 T and the inputs it feeds 0.2 T. Every other unit
# output, and every input it feeds, gets 0.5 T. A path from a unit input to a
# unit output is then left 0.3 T after a registered sender and nothing after
# a logic one, so such a chain must be cut in the RTL. The registered ports
# come from the default build's RTL (syn/unit_ports.tcl, written by
# scripts/gen_unit_ports.py). The reset synchronizer counts as a registered
# sender. A module outside that table, such as a Doppler part laid out alone,
# takes 0.5 T on every unit port.
#
# The ingress busy flag, its early frame request and the memory idle flag are
# shallow logic of their sender's own flops, with no input in their cone, and
# control takes them through its refusal logic to PSLVERR in the same cycle.
# They are given 0.3 T in the sender and 0.7 T in control, because 0.5 T, the
# clock latency and the 0.3 T output delay of PSLVERR would leave that logic
# no time.
#
# The minimum delays of a net between units meet at the clock edge. A unit
# output must not change before the edge at its reference pin, and the
# receiver's hold checks take its inputs to change from that edge on. The
# sender's clock-to-output time then covers its side, whereas a later split
# would cost every unit output hold buffers.
set unit_max [expr {0.50 * $clk_period}]
set registered_out_max [expr {0.80 * $clk_period}]
set registered_in_max [expr {0.20 * $clk_period}]
set flag_out_max [expr {0.70 * $clk_period}]
set flag_in_max [expr {0.30 * $clk_period}]
set unit_in_min 0.0
set unit_out_min 0.0
array set flag_outputs {sgr_ingress {busy_o frame_start_next_o} sgr_mem_port idle_o}
array set flag_inputs {sgr_ctrl {ingress_busy_i frame_start_next_i mem_idle_i}}

set unit_inputs {}
set unit_outputs {}
set registered_inputs_here {}
set registered_outputs_here {}
set data_outputs [all_outputs]
set reference_clock_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
if { $::env(DESIGN_NAME) ne "sgr_top" && $reference_clock_pin ne "" } {
  set block_inputs [get_ports -quiet {s_axis_* m_axi_* psel_i penable_i pwrite_i \
    paddr_i* pwdata_i* pstrb_i* pprot_i*}]
  set block_outputs [get_ports -quiet {s_axis_* m_axi_* prdata_o* pready_o pslverr_o irq_o}]
  set unit_inputs [delete_from_list $data_inputs $block_inputs]
  set data_inputs [delete_from_list $data_inputs $unit_inputs]
  set unit_outputs [delete_from_list $data_outputs $block_outputs]
  set data_outputs [delete_from_list $data_outputs $unit_outputs]

  source [file join [file dirname $::env(SDC_FILE)] unit_ports.tcl]
  if { [info exists registered_outputs($::env(DESIGN_NAME))] } {
    set registered_inputs_here [get_ports $registered_inputs($::env(DESIGN_NAME))]
    set registered_outputs_here [get_ports $registered_outputs($::env(DESIGN_NAME))]
  }
}

if { [llength $data_inputs] > 0 } {
  set_input_delay -max $in_max -clock clk $data_inputs
  set_input_delay -min $in_min -clock clk $data_inputs
}
if { [llength $data_outputs] > 0 } {
  set_output_delay -max $out_max -clock clk $data_outputs
  set_output_delay -min $out_min -clock clk $data_outputs
}

# Registered ports and the flags are set after the rest, and their maximum
# delay replaces the 0.5 T given to every unit port.
if { [llength $unit_inputs] > 0 } {
  set_input_delay -max $unit_max -clock clk -reference_pin $reference_clock_pin $unit_inputs
  set_input_delay -min $unit_in_min -clock clk -reference_pin $reference_clock_pin $unit_inputs
}
if { [llength $unit_outputs] > 0 } {
  set_output_delay -max $unit_max -clock clk -reference_pin $reference_clock_pin $unit_outputs
  set_output_delay -min $unit_out_min -clock clk -reference_pin $reference_clock_pin $unit_outputs
}
if { [llength $registered_inputs_here] > 0 } {
  set_input_delay -max $registered_in_max -clock clk -reference_pin $reference_clock_pin \
    $registered_inputs_here
}
if { [llength $registered_outputs_here] > 0 } {
  set_output_delay -max $registered_out_max -clock clk -reference_pin $reference_clock_pin \
    $registered_outputs_here
}
if { [info exists flag_outputs($::env(DESIGN_NAME))] && $reference_clock_pin ne "" } {
  set_output_delay -max $flag_out_max -clock clk -reference_pin $reference_clock_pin \
    [get_ports $flag_outputs($::env(DESIGN_NAME))]
}
if { [info exists flag_inputs($::env(DESIGN_NAME))] && $reference_clock_pin ne "" } {
  set_input_delay -max $flag_in_max -clock clk -reference_pin $reference_clock_pin \
    [get_ports $flag_inputs($::env(DESIGN_NAME))]
}

# RESET
# At the top, rst_ni only clears the reset synchronizer, whose flops take it
# asynchronously, so the port has no timed path. The synchronized reset keeps
# its recovery and removal checks, and so does a unit's rst_ni above.
if { $::env(DESIGN_NAME) eq "sgr_top" } {
  set_false_path -from [get_ports rst_ni]
}
