UNIT_TOP := tb_switch

# make test runs every module at 4 ports and 2 planes on Verilator, all sharing one build, and
# six of them at full size on the simulator. -Og compiles in half the time of -O1 and runs as
# fast; -O0 compiles faster still but runs seven times slower.
UNIT_SIMS := sim verilator
UNIT_ARGS_verilator := -GNUM_PORTS=4 -GNUM_PLANES=2 -CFLAGS -Og
UNIT_SPLIT := 1
UNIT_TESTS := tb.test_basic tb.test_traffic tb.test_errors tb.test_planes tb.test_resets \
              tb.test_stats tb.test_events tb.test_corners tb.test_cong tb.test_power
UNIT_TESTS_sim := tb.test_basic tb.test_traffic tb.test_errors tb.test_planes tb.test_cong tb.test_power

# make perf runs the measurements, enumeration, and the modules that make test runs only at
# 4 ports, at full size on the simulator
UNIT_LONG_TESTS := tb.test_enum tb.test_perf tb.test_resets tb.test_stats tb.test_events \
                   tb.test_corners
