# Layout settings of ins_seq

# Repair hold with 10 ps in hand. Without a margin the flight registers met hold at the
# fast corner by about a femtosecond in the flow's figures and missed by 0.4 fs when that
# corner was timed alone.
export HOLD_SLACK_MARGIN  = 10
