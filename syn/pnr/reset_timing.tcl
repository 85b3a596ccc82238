# Time the reset's recovery and removal once placement has buffered it
unset_path_exceptions -from [get_ports rst_ni]
