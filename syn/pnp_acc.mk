# Accumulator layout settings

# Repair hold with a wider margin. At a margin of 5 ps, detailed routing left
# the write data of two accumulator buffer macros (50 ps hold in their
# Liberty) and two drain outputs up to 1.2 ps short of hold at the fast corner.
export HOLD_SLACK_MARGIN = 20
