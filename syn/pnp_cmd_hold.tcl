# Hold repair of the command processor after the clock tree
#
# Sourced by the flow at the end of its clock tree step. The unit has about
# 10,000 cells and some 900 registered outputs, each of which needs hold
# buffers, so the step's own repair stops at its cap of a fifth of the cells.
# Repair hold again with a higher cap, then legalize the new buffers.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50
detailed_placement
check_placement -verbose
