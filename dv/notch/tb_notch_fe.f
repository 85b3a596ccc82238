-f rtl/notch.f
rtl/fe/bg_fe_dc.sv
rtl/fe/bg_fe_mix.sv
rtl/fe/bg_fe_fir.sv
rtl/fe/bg_fe.sv
dv/notch/tb_notch_fe.sv
