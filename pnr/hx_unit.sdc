# Clock and port constraints for one unit of hx_detector laid out alone; time unit ps.

set clk_period 2500
# The port delays are the budgets of the top level, because the logic and wire on the far
# side of a port are not in this layout.
set io_max     [expr {0.4 * $clk_period}]
set io_min     50

create_clock -name clk -period $clk_period [get_ports clk]

# PORT CLOCK
# A port faces a register of another unit on the same clock tree. Until the tree is built the
# ports are timed from a virtual clock without latency, which is the ideal edge. After CTS,
# pnr/io_latency.tcl moves every port delay to clk, referenced to the earliest and latest
# register clock pins of this unit's tree at each corner, and removes clk_io.
create_clock -name clk_io -period $clk_period

# Both clocks keep the 50 ps of uncertainty of the top level, because the jitter between two
# units is not in this layout.
set_clock_uncertainty 50 [get_clocks {clk clk_io}]

# INPUTS
# The reset is timed like any other input, so recovery and removal are checked at the
# flops that it clears.
set inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk_io $inputs
set_input_delay -min $io_min -clock clk_io $inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs

# OUTPUTS
set_output_delay -max $io_max -clock clk_io [all_outputs]
set_output_delay -min $io_min -clock clk_io [all_outputs]
set_load 2 [all_outputs]
