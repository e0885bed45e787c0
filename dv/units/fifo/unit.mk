UNIT_TOP := ins_fifo
UNIT_TESTS := test_fifo
UNIT_ARGS := -GWIDTH=8 -GDEPTH=5
