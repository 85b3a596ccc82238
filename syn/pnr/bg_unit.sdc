# Layout timing of one unit: 320 MHz on clk_i, every port against the same clock (ASAP7 units are ps)
set period 3125
create_clock -name clk -period $period [get_ports clk_i]

# Jitter and margin spread over a whole cycle for setup; hold compares one edge with itself, so
# only the tree's on-chip variation is left for it
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 30 [get_clocks clk]

set data_in [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]

# Inputs: the neighbouring unit drives each port from its register through its output logic and the top's wires, which take at most 30 % of the period
set_input_delay -max [expr {0.30 * $period}] -clock clk $data_in
# Inputs: the earliest change is the neighbour's register alone, clocked no earlier than the shortest tree insertion (about 100 ps at the fast corner), plus its clock-to-Q (about 25 ps)
set_input_delay -min 125 -clock clk $data_in

# Outputs: the neighbour's input logic, its setup and the top's wires take at most 30 % of the period
set_output_delay -max [expr {0.30 * $period}] -clock clk [all_outputs]
# Outputs: the neighbour's register sits on the same balanced tree, so it needs the data held for its hold time alone (about 10 ps)
set_output_delay -min 10 -clock clk [all_outputs]

# Reset: released by the top's synchronizer register, which reaches every unit over the top's widest tree (40 % of the period at the latest)
set_input_delay -max [expr {0.40 * $period}] -clock clk [get_ports rst_ni]
set_input_delay -min 125 -clock clk [get_ports rst_ni]

# Before placement only data pins are timed: the reset fans out to every register unbuffered until
# placement builds its tree. The layout's clock tree step takes this exception off again.
set_false_path -from [get_ports rst_ni]
