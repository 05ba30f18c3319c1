# MAC array layout settings

# Lay out 2 of the 16 position groups, about 125,000 cells, because the whole
# array is estimated at an hour and 16 GB. The array's control still drives
# two groups placed apart, so its nets to every group are buffered, wired and
# timed, at an eighth of the full array's load.
export VERILOG_TOP_PARAMS = POSITION_GROUPS 2
