# Timing repair after the clock tree, once the ports are referenced to the tree.

# The flow's own repair after CTS is turned off (SKIP_CTS_REPAIR_TIMING), because it would
# run before this hook and pad every input for ports still on the ideal edge. It runs here
# instead, once the ports have moved to the tree.
source [file join [file dirname [info script]] io_latency.tcl]
set_port_reference

repair_timing_helper
detailed_placement

# The flow's pass stops at its buffer limit on the units with many inputs, so a second
# hold repair may add buffers up to 60% of the instances.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
