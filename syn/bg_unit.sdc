# Unit-level timing: 320 MHz on clk_i, ports timed against the same clock (ASAP7 units are ps)
set period 3125
create_clock -name clk -period $period [get_ports clk_i]
set_clock_uncertainty 100 [get_clocks clk]
set data_in [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]

# Data inputs and outputs
set_input_delay -max [expr {0.3 * $period}] -clock clk $data_in
set_input_delay -min 20 -clock clk $data_in
set_output_delay -max [expr {0.3 * $period}] -clock clk [all_outputs]
set_output_delay -min 20 -clock clk [all_outputs]

# Reset, from the top's synchronizer at the latest 40 % into the cycle
set_input_delay -max [expr {0.4 * $period}] -clock clk [get_ports rst_ni]
set_input_delay -min 20 -clock clk [get_ports rst_ni]

# Synthesis sees the reset as one unbuffered net to every register, so it is left out here. The
# layout times its recovery and removal once placement has buffered it (syn/pnr/bg_unit.sdc).
set_false_path -from [get_ports rst_ni]
