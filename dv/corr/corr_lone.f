-f rtl/corr.f
dv/corr/tb_corr.sv
dv/corr/tb_corr_lone.sv
dv/corr/corr_model.cpp
