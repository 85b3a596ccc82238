dv/lib/bg_lib_tb_pkg.sv
rtl/lib/bg_cordic_atan_pkg.sv
rtl/lib/bg_cordic.sv
dv/lib/tb_bg_cordic_unit.sv
dv/lib/tb_bg_cordic.sv
