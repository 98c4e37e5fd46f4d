# Timing constraints for the block and for each unit laid out alone

set period 2604
create_clock -name clk -period $period [get_ports clk_i]

# Budget port delays against logic outside the block
# Every port gets a maximum of 20% and a minimum of 5% of the period, so a
# path from or to a port keeps 80% of the cycle and hold is checked against
# an early arrival. The reset input is timed like any other input because
# its deassertion is synchronized inside the block.
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max [expr {0.20 * $period}] -clock clk $inputs
set_input_delay -min [expr {0.05 * $period}] -clock clk $inputs
set_output_delay -max [expr {0.20 * $period}] -clock clk $outputs
set_output_delay -min [expr {0.05 * $period}] -clock clk $outputs

# Delay the earliest change of inputs between units
# Inside the block, an input of a unit laid out alone is driven by a register
# of a neighbouring unit on the same clock tree, so it cannot change before
# that register sees the clock. The minimum delay of these inputs adds 100 ps
# for the insertion delay, below the earliest register clock that the trees
# of oyx_dma, oyx_fbuf and oyx_pack reach at BC (103 ps in oyx_pack). The
# reset and the block ports (APB and AXI) keep the budget above, so the whole
# block is timed as before.
set insertion 100
foreach port $inputs {
  if {![regexp {^(rst_ni$|apb_|m_axi_)} [get_name $port]]} {
    set_input_delay -min [expr {$insertion + 0.05 * $period}] -clock clk $port
  }
}

# Drive the inputs and load the outputs like neighbouring logic
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.9 $outputs
