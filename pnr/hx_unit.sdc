# Clock and port constraints for one unit of hx_detector laid out alone; time unit ps.

set clk_period 2500
set io_max     [expr {0.4 * $clk_period}]
set io_min     50

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# INPUTS
# The reset is timed like any other input, so recovery and removal are checked at the
# flops that it clears.
set inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $inputs
set_input_delay -min $io_min -clock clk $inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs

# OUTPUTS
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]
set_load 2 [all_outputs]
