# 320 MHz single clock, times in ps

set clock_period 3125
set clock_port [get_ports i_clk]

create_clock -name core_clock -period $clock_period $clock_port

set data_inputs [delete_from_list [all_inputs] $clock_port]
set data_outputs [all_outputs]

# External logic takes 30 % of the period at most and 5 % at least
set_input_delay -clock core_clock -max [expr {$clock_period * 0.30}] $data_inputs
set_input_delay -clock core_clock -min [expr {$clock_period * 0.05}] $data_inputs
set_output_delay -clock core_clock -max [expr {$clock_period * 0.30}] $data_outputs
set_output_delay -clock core_clock -min [expr {$clock_period * 0.05}] $data_outputs
