# Hold repair after the clock tree, with no cap on the buffers it adds. Every
# input port of a unit needs about the tree's insertion delay as padding,
# because its minimum delay is counted from the ideal clock edge at the port,
# and the default cap stopped short of that on the larger units.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
