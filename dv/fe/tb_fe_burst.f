-f rtl/fe.f
dv/fe/tb_fe_core.sv
dv/fe/tb_fe_burst.sv
