# CLOCK
# Times are in picoseconds, the unit of the ASAP7 standard-cell libraries.
set clock_period 1667
create_clock -name clk -period $clock_period [get_ports i_clk]

# PORT DELAYS
# Neighbouring logic takes about a third of the cycle on each side of a port, so a path from an
# input to an output gets the third left between them.
set clock_port [get_ports i_clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]

set_input_delay -clock clk -max [expr {0.35 * $clock_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.35 * $clock_period}] [all_outputs]

# The earliest change at a port comes from a neighbour's flip-flop at the fast corner: 134 ps of
# clock insertion, the least that the layout of yf_code_mem on a3a091a gave a clock pin at BC,
# and 32 ps of clock-to-q for DFFHQNx1 at its smallest slew and load. An input changes no earlier
# than that, and an output must not change earlier either, because the neighbour's hold check
# assumes it.
set fast_insertion 134
set fast_clock_to_q 32
set earliest_change [expr {$fast_insertion + $fast_clock_to_q}]

set_input_delay -clock clk -min $earliest_change $data_inputs
set_output_delay -clock clk -min [expr {-$earliest_change}] [all_outputs]
