dv/lib/bg_lib_tb_pkg.sv
rtl/lib/bg_ram_sp.sv
rtl/lib/macros/fakeram7_128x64.sv
rtl/lib/macros/fakeram7_2048x39.sv
rtl/lib/macros/fakeram7_256x256.sv
rtl/lib/macros/fakeram7_256x32.sv
rtl/lib/macros/fakeram7_64x256.sv
rtl/lib/macros/fakeram_256x128.sv
rtl/lib/macros/fakeram_256x64.sv
rtl/lib/macros/fakeram_512x8.sv
dv/lib/tb_bg_ram_sp_unit.sv
dv/lib/tb_bg_ram_sp.sv
