UNIT_TOP := tb_switch
UNIT_TESTS := tb.test_basic tb.test_traffic tb.test_planes tb.test_errors
UNIT_LONG_TESTS := tb.test_enum tb.test_perf
