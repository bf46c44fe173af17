# CLOCK
# Times are in picoseconds, the unit of the ASAP7 standard-cell libraries.
set clock_period 1667
create_clock -name clk -period $clock_period [get_ports i_clk]

# PORT DELAYS
# Neighbouring logic takes about a third of the cycle on each side of a port.
set clock_port [get_ports i_clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]

set_input_delay -clock clk -max [expr {0.35 * $clock_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.03 * $clock_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.35 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min [expr {0.03 * $clock_period}] [all_outputs]
