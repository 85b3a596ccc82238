-f rtl/corr.f
dv/corr/tb_corr.sv
dv/corr/tb_corr_window_seed2.sv
dv/corr/corr_model.cpp
