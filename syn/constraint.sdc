# Timing constraints for the block and for each unit laid out alone

set period 2604
create_clock -name clk -period $period [get_ports clk_i]

# Budget port delays
# Every port gets a maximum of 20% and a minimum of 5% of the period, so a
# path from or to a port keeps 80% of the cycle and hold is checked against
# an early arrival. The reset input is timed like any other input because
# its deassertion is synchronized inside the block.
set budget_max [expr {0.20 * $period}]
set budget_min [expr {0.05 * $period}]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max $budget_max -clock clk $inputs
set_input_delay -min $budget_min -clock clk $inputs
set_output_delay -max $budget_max -clock clk $outputs
set_output_delay -min $budget_min -clock clk $outputs

# Find the outputs that leave the block
# A unit laid out alone drives the block ports named here and feeds other
# units or parts from all its other outputs. The whole block drives block
# ports alone.
if {![info exists ::env(DESIGN_NAME)]} {
  error "constraint.sdc: DESIGN_NAME is not set"
}
set design $::env(DESIGN_NAME)
set block_outputs [dict create \
  oyx_top {*} \
  oyx_regs {apb_prdata_o* apb_pready_o apb_pslverr_o irq_o} \
  oyx_dma {axi_rd_req_o* axi_wr_req_o*}]
set leaving {}
if {[dict exists $block_outputs $design]} {
  foreach pattern [dict get $block_outputs $design] {
    foreach port [get_ports -quiet $pattern] {
      lappend leaving [get_name $port]
    }
  }
}

# Hold unit outputs until the receiving inputs may change
# An output read by another unit gets the negative of the minimum input
# delay, so the driving unit itself guarantees the early arrival that the
# receiving unit is timed against, and the hold check of a path between two
# units composes from the two layouts. This assumes the clock reaches the
# clock port of every unit at the same time.
foreach port $outputs {
  if {[lsearch -exact $leaving [get_name $port]] < 0} {
    set_output_delay -min [expr {-$budget_min}] -clock clk $port
  }
}

# Drive the inputs and load the outputs like neighbouring logic
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.9 $outputs
