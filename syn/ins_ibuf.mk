# Layout settings of ins_ibuf

# Place the 82 RAM macros by script. The macro placer put small register files side by side
# with their pin edges a few microns from the back of the next one, and the router could
# not reach the pins of fakeregfile_128x64 there.
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/ins_ibuf_macros.tcl

# Cut rows 9 um left and right of every macro, because all macro pins lie on those edges
# and the router needs the room free of cells and their supply rails to reach them.
export MACRO_ROWS_HALO_X   = 9

# Place pins at least two tracks apart and on the top and bottom edges only, because the
# cell banks stand along the left and right edges.
export PLACE_PINS_ARGS     = -min_distance 2 -min_distance_in_tracks -exclude left:* -exclude right:*

# Spread the cells further, because the bank read and write multiplexers crowd the wires
# around them at the common density.
export PLACE_DENSITY       = 0.40
