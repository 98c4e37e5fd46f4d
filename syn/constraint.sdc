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

# Drive the inputs and load the outputs like neighbouring logic
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.9 $outputs
