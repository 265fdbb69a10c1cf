# 320 MHz, times in ps
set clock_period 3125
set clock_port [get_ports i_clk]

create_clock -name core_clock -period $clock_period $clock_port
set_clock_uncertainty 50 [get_clocks core_clock]

# port budgets
# The neighbours launch and capture from the same clock, so every port gets 30% of the period at
# most and 5% at least, leaving 40% for a path that passes straight through the block. The
# synchronous reset is one of these inputs.
set data_inputs [delete_from_list [all_inputs] [list $clock_port]]
set_input_delay -clock core_clock -max [expr {0.30 * $clock_period}] $data_inputs
set_input_delay -clock core_clock -min [expr {0.05 * $clock_period}] $data_inputs
set_output_delay -clock core_clock -max [expr {0.30 * $clock_period}] [all_outputs]
set_output_delay -clock core_clock -min [expr {0.05 * $clock_period}] [all_outputs]

# design rules
set_max_fanout 32 [current_design]
set_max_transition 320 [current_design]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
