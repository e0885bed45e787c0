# Hold repair after clock tree synthesis
# Run hold repair again with room for more buffers, because the default buffer limit stops
# it on the wide data pipelines, whose flop-to-flop paths have no logic between them.
set hold_margin [expr {[info exists ::env(HOLD_SLACK_MARGIN)] ? $::env(HOLD_SLACK_MARGIN) : 0}]
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
