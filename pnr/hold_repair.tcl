# Hold repair after the clock tree, with a larger buffer allowance than the flow's own pass.

# A unit's inputs are timed from the ideal clock at its ports while its flops sit behind
# the clock tree, so nearly every input path needs hold buffers. The flow's pass stops
# at its buffer limit on the units with many inputs.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
