# HOLD REPAIR
# A unit with thousands of registered input ports needs more hold buffers
# than the flow's repair allows, which is a fifth of the cells. The repair is
# run again here without that limit, and the new buffers are legalized.
repair_timing -hold -hold_margin 0 -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
