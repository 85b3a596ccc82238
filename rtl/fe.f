rtl/bg_pkg.sv
-f rtl/lib.f
rtl/fe/bg_fe_dc.sv
rtl/fe/bg_fe_mix.sv
rtl/fe/bg_fe_fir.sv
rtl/fe/bg_fe.sv
