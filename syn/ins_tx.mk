# Layout settings of ins_tx

# Repair hold with 20 ps in hand. Hold repair after global routing adds about 11,000
# buffers, and routing them moved paths that had just met hold up to 21 ps short.
export HOLD_SLACK_MARGIN  = 20
