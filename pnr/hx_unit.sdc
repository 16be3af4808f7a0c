# Clock and port constraints for one unit of hx_detector laid out alone; time unit ps.

set clk_period 2500
set io_max     [expr {0.4 * $clk_period}]
set io_min     50

create_clock -name clk -period $clk_period [get_ports clk]

# PORT CLOCK
# Ports are timed from a virtual clock that stands for the clock tree of the neighbouring
# unit. Its latency is zero while clocks are ideal, and pnr/io_latency.tcl sets its early
# and late source latency to the smallest and largest insertion delay of this unit's own
# tree after CTS, so that a port path is timed against a tree like its own, at the
# pessimistic end for each check.
create_clock -name clk_io -period $clk_period

# The port delays keep the budgets of the top level (40% of the period and 50 ps) and both
# clocks keep its 50 ps of uncertainty, because the logic and wire on the far side of a port
# and the jitter between two units are not in this layout.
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
