# Layout settings of ins_cfg

# Repair hold with 10 ps in hand. With no margin the routed layout met hold at the fast
# corner by only 0.1 ps (notice_r), which a later extraction or timer can turn negative.
export HOLD_SLACK_MARGIN  = 10
