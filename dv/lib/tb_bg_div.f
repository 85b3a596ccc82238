dv/lib/bg_lib_tb_pkg.sv
rtl/lib/bg_div.sv
dv/lib/tb_bg_div_unit.sv
dv/lib/tb_bg_div.sv
