# Top-level timing: 320 MHz on clk, separate minimum and maximum delays on every port
set period 3125
create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty 100 [get_clocks clk]
set data_in [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max [expr {0.4 * $period}] -clock clk $data_in
set_input_delay -min 20 -clock clk $data_in
set_output_delay -max [expr {0.4 * $period}] -clock clk [all_outputs]
set_output_delay -min 20 -clock clk [all_outputs]
# The reset is released through the internal synchronizer
set_false_path -from [get_ports rst_n]
