UNIT_TOP := tb_switch
UNIT_TESTS := tb.test_basic tb.test_traffic tb.test_planes tb.test_errors
UNIT_LONG_TESTS := tb.test_enum tb.test_perf
# Each module runs on its own so the four share the machine's cores
UNIT_SPLIT := 1
# Verilator's C++ build of the full-size switch does not finish in CI time, and the
# tests address all sixteen ports, so the top level runs on the team simulator only
UNIT_SIMS := sim
