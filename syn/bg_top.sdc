# Top-level timing: 320 MHz on clk, separate minimum and maximum delays on every port
set period 3125
create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty 100 [get_clocks clk]
set data_in [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

# Data inputs and outputs
set_input_delay -max [expr {0.4 * $period}] -clock clk $data_in
set_input_delay -min 20 -clock clk $data_in
set_output_delay -max [expr {0.4 * $period}] -clock clk [all_outputs]
set_output_delay -min 20 -clock clk [all_outputs]

# Reset
set_input_delay -max [expr {0.4 * $period}] -clock clk [get_ports rst_n]
set_input_delay -min 20 -clock clk [get_ports rst_n]

# rst_n drives only the asynchronous clear of the reset synchronizer, whose two stages retime its
# release to clk. Neither edge has a timing relation to clk at the pin, so it is left out.
set_false_path -from [get_ports rst_n]
