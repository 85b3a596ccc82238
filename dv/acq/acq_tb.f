rtl/bg_pkg.sv
-f rtl/lib.f
rtl/acq/bg_acq_pkg.sv
rtl/acq/bg_acq_fold.sv
rtl/acq/bg_acq_seq.sv
rtl/acq/bg_acq_accum.sv
rtl/acq/bg_acq_peak.sv
rtl/acq/bg_acq_handoff.sv
rtl/acq/bg_acq.sv
rtl/corr/bg_corr_tpl.sv
rtl/corr/bg_corr_feed.sv
rtl/corr/bg_corr_acq.sv
rtl/corr/bg_corr_engine.sv
rtl/corr/bg_corr_out.sv
rtl/corr/bg_corr.sv
dv/acq/tb_acq.sv
