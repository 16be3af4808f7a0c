# Timing repair after the clock tree, once the port clock has the tree's latency.

# The flow's own repair after CTS is turned off (SKIP_CTS_REPAIR_TIMING), because it would
# run before this hook and pad every input for a port clock without latency. This is the
# same repair, with a larger buffer allowance for the units with many inputs.
source [file join [file dirname [info script]] io_latency.tcl]
set_io_latency

repair_timing_helper -max_buffer_percent 60
detailed_placement
check_placement -verbose
