# Clock and port timing for ins_switch and its units
set clock_period 2500
create_clock -name core_clock -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# Port budgets
# The controllers and the APB requester launch and capture on the same clock. Every port but
# the clock gets a separate maximum (500 ps) and minimum (50 ps) delay, so that setup and hold
# are both checked at the ports. A unit laid out or synthesized alone gets the same budgets.
set in_ports [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max 500 -clock core_clock $in_ports
set_input_delay -min 50 -clock core_clock $in_ports
set_output_delay -max 500 -clock core_clock [all_outputs]
set_output_delay -min 50 -clock core_clock [all_outputs]
set_load 5 [all_outputs]

# Exceptions
# None. The resets are synchronous and are timed as data, and so are quasi-static inputs
# such as a unit's port number, because a false or multicycle path there would hide a path
# that the RTL has to meet in one cycle.
