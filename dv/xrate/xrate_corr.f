-f rtl/corr.f
rtl/xrate/bg_xrate_cfg.sv
rtl/xrate/bg_xrate_int.sv
rtl/xrate/bg_xrate_amp.sv
rtl/xrate/bg_xrate_decide.sv
rtl/xrate/bg_xrate_cancel.sv
rtl/xrate/bg_xrate.sv
dv/xrate/tb_xrate_corr.sv
