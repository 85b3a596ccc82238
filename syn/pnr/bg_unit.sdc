# Layout timing of one unit: 320 MHz on clk_i, every port against the same clock (ASAP7 units are ps)
set period 3125
create_clock -name clk -period $period [get_ports clk_i]

# Jitter and margin spread over a whole cycle for setup; hold compares one edge with itself, so
# only the tree's on-chip variation is left for it
set hold_uncertainty 30
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

set data_in [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]

# Inputs: the neighbouring unit drives each port from its register through its output logic and the top's wires, which take at most 30 % of the period
set_input_delay -max [expr {0.30 * $period}] -clock clk $data_in
# Inputs: the earliest change is the neighbour's register alone, clocked no earlier than the shortest tree insertion (about 100 ps at the fast corner), plus its clock-to-Q (about 25 ps)
set earliest_change 125
set_input_delay -min $earliest_change -clock clk $data_in

# Outputs: the neighbour's input logic, its setup and the top's wires take at most 30 % of the period
set_output_delay -max [expr {0.30 * $period}] -clock clk [all_outputs]
# Outputs: every output is held to the earliest change that the neighbours' inputs assume. The hold
# check at a port requires arrival no earlier than the hold uncertainty minus the minimum delay, so
# -95 ps here holds the data until 125 ps after the edge.
set_output_delay -min [expr {$hold_uncertainty - $earliest_change}] -clock clk [all_outputs]

# Reset: released by the top's synchronizer register, which reaches every unit over the top's widest tree (40 % of the period at the latest)
set_input_delay -max [expr {0.40 * $period}] -clock clk [get_ports rst_ni]
set_input_delay -min $earliest_change -clock clk [get_ports rst_ni]

# Before placement only data pins are timed: the reset fans out to every register unbuffered until
# placement builds its tree. The layout's clock tree step takes this exception off again.
set_false_path -from [get_ports rst_ni]
