-f rtl/ecd.f
dv/ecd/ecd_model.cpp
dv/ecd/tb_ecd_pkg.sv
dv/ecd/tb_ecd_env.sv
dv/ecd/tb_ecd_range.sv
