UNIT_TOP := tb_switch

# make test runs the 4-port, 2-plane switch on Verilator. Every Verilator run builds the
# design again (about 4 CPU minutes), so the modules run in two groups of about three
# minutes each rather than one build per module. -Og compiles in half the time of -O1 and
# runs as fast; -O0 compiles faster still but runs seven times slower.
UNIT_SIMS := verilator
UNIT_ARGS_verilator := -GNUM_PORTS=4 -GNUM_PLANES=2 -CFLAGS -Og
UNIT_SPLIT := 1
UNIT_TESTS := tb.test_basic,tb.test_traffic,tb.test_errors,tb.test_resets,tb.test_stats \
              tb.test_planes,tb.test_events,tb.test_corners

# make perf runs the full-size switch on the simulator: the measurements, enumeration, and
# every module again, including the tests that need sixteen ports or four planes
UNIT_LONG_TESTS := tb.test_enum tb.test_perf tb.test_basic tb.test_traffic tb.test_errors \
                   tb.test_resets tb.test_stats tb.test_planes tb.test_events tb.test_corners
