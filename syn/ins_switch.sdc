# Clock and port timing for ins_switch
set clock_period 2500
create_clock -name core_clock -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# Port budgets: the controllers and the APB requester launch and capture on the same clock
set in_ports [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max 500 -clock core_clock $in_ports
set_input_delay -min 50 -clock core_clock $in_ports
set_output_delay -max 500 -clock core_clock [all_outputs]
set_output_delay -min 50 -clock core_clock [all_outputs]
set_load 5 [all_outputs]
