# Clock and port constraints for hx_detector; time unit ps.

set clk_period 2500
set io_max     [expr {0.4 * $clk_period}]
set io_min     50

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# INPUTS
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -all -inline -not -exact $data_inputs [get_ports rst_ni]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs

# The reset passes through the synchronizer and is timed on release only.
set_input_delay -max $io_max -clock clk [get_ports rst_ni]
set_input_delay -min $io_min -clock clk [get_ports rst_ni]

# OUTPUTS
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

set_load 2 [all_outputs]
