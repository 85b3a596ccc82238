-f rtl/corr.f
dv/corr/tb_corr.sv
dv/corr/tb_corr_reset.sv
dv/corr/corr_model.cpp
