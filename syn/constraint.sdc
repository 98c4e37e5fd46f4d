# Timing constraints for the block and for each unit laid out alone

set period 2604
create_clock -name clk -period $period [get_ports clk_i]

# Budget port delays
# Every port gets a maximum delay of 20% of the period, so a path from or to
# a port keeps 80% of the cycle. The ports of the block get a minimum of 5%,
# so hold is checked against an early arrival. The reset input is timed like
# any other input because its deassertion is synchronized inside the block.
set budget_max [expr {0.20 * $period}]
set budget_min [expr {0.05 * $period}]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# Find the ports of the block
# A unit laid out alone reaches the block ports named here, and every other
# port connects it to another unit or part. Every port of the whole block is
# a block port.
if {![info exists ::env(DESIGN_NAME)]} {
  error "constraint.sdc: DESIGN_NAME is not set"
}
set design $::env(DESIGN_NAME)
set block_port_patterns [dict create \
  oyx_top {*} \
  oyx_regs {apb_* irq_o} \
  oyx_dma {axi_rd_req_o* axi_rd_rsp_i* axi_wr_req_o* axi_wr_rsp_i*}]
set block_ports {}
if {[dict exists $block_port_patterns $design]} {
  foreach pattern [dict get $block_port_patterns $design] {
    foreach port [get_ports -quiet $pattern] {
      lappend block_ports [get_name $port]
    }
  }
}
set block_inputs {}
set block_outputs {}
set unit_inputs {}
set unit_outputs {}
foreach port $inputs {
  if {[lsearch -exact $block_ports [get_name $port]] >= 0} {
    lappend block_inputs $port
  } else {
    lappend unit_inputs $port
  }
}
foreach port $outputs {
  if {[lsearch -exact $block_ports [get_name $port]] >= 0} {
    lappend block_outputs $port
  } else {
    lappend unit_outputs $port
  }
}

# Time the block ports from the clock edge
if {[llength $block_inputs] > 0} {
  set_input_delay -max $budget_max -clock clk $block_inputs
  set_input_delay -min $budget_min -clock clk $block_inputs
}
if {[llength $block_outputs] > 0} {
  set_output_delay -max $budget_max -clock clk $block_outputs
  set_output_delay -min $budget_min -clock clk $block_outputs
}

# Time the ports between units from the clock at a reference register
# The clock tree of a unit laid out alone reaches its registers about 200 ps
# after the clock port at WC and 70 to 100 ps after it at BC, so no fixed
# minimum delay fits both ends of a path between two units at both corners.
# A port between units is timed instead from the clock arrival at one flop of
# the unit, the first by name. An input may change 20 ps after that arrival,
# and an output must not change before then, so the hold checks of the two
# layouts together cover a path between units, provided that the top level
# clocks the reference flops of all units at the same time. A flop output
# through its output buffer takes about 55 ps at BC.
set unit_hold 20
if {[llength $unit_inputs] + [llength $unit_outputs] > 0} {
  set flop_clocks {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
      lappend flop_clocks [get_full_name $pin]
    }
  }
  if {[llength $flop_clocks] == 0} {
    error "constraint.sdc: $design has ports to other units but no flop"
  }
  set reference [get_pins [lindex [lsort $flop_clocks] 0]]
  if {[llength $unit_inputs] > 0} {
    set_input_delay -max $budget_max -clock clk -reference_pin $reference $unit_inputs
    set_input_delay -min $unit_hold -clock clk -reference_pin $reference $unit_inputs
  }
  if {[llength $unit_outputs] > 0} {
    set_output_delay -max $budget_max -clock clk -reference_pin $reference $unit_outputs
    set_output_delay -min [expr {-$unit_hold}] -clock clk -reference_pin $reference \
      $unit_outputs
  }
}

# Drive the inputs and load the outputs like neighbouring logic
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.9 $outputs
