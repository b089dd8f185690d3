# 320 MHz single clock, times in ps

set clock_period 3125
set clock_port [get_ports i_clk]

create_clock -name core_clock -period $clock_period $clock_port

set data_inputs [delete_from_list [all_inputs] $clock_port]
set data_outputs [all_outputs]

# External logic takes 30 % of the period at most and 5 % at least. The
# registers of the neighbouring units that drive and sample these ports sit
# on the same clock tree as this unit's own, so once the tree is built the
# CTS stage counts the delays from the clock arrival at this unit's sinks
# (syn/cts_ports.tcl), inputs from the earliest sink and outputs from the
# latest. Until then the clock is ideal and they count from its source.
set_input_delay -clock core_clock -max [expr {$clock_period * 0.30}] $data_inputs
set_input_delay -clock core_clock -min [expr {$clock_period * 0.05}] $data_inputs
set_output_delay -clock core_clock -max [expr {$clock_period * 0.30}] $data_outputs
set_output_delay -clock core_clock -min [expr {$clock_period * 0.05}] $data_outputs
