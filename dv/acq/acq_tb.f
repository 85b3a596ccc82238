-f rtl/acq.f
rtl/corr/bg_corr_tpl.sv
rtl/corr/bg_corr_feed.sv
rtl/corr/bg_corr_acq.sv
rtl/corr/bg_corr_engine.sv
rtl/corr/bg_corr_out.sv
rtl/corr/bg_corr.sv
dv/acq/tb_acq.sv
