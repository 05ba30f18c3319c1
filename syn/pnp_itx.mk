# Input transform layout settings

# Repair hold with a wider margin. At a margin of 5 ps, detailed routing left
# seven outputs of the second block's transformed inputs up to 5.1 ps short
# of hold at the fast corner.
export HOLD_SLACK_MARGIN = 20
