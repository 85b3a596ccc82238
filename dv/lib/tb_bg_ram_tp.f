dv/lib/bg_lib_tb_pkg.sv
rtl/lib/bg_ram_tp.sv
rtl/lib/macros/fakeregfile_128x64.sv
rtl/lib/macros/fakeregfile_32x46.sv
rtl/lib/macros/fakeregfile_64x64.sv
dv/lib/tb_bg_ram_tp_unit.sv
dv/lib/tb_bg_ram_tp.sv
