dv/lib/bg_lib_tb_pkg.sv
rtl/lib/bg_rst_sync.sv
dv/lib/tb_bg_rst_sync_unit.sv
dv/lib/tb_bg_rst_sync.sv
