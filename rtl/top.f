rtl/bg_pkg.sv
-f rtl/lib.f
rtl/tbase/bg_tbase_tod.sv
rtl/tbase/bg_tbase_pps.sv
rtl/tbase/bg_tbase.sv
rtl/notch/bg_notch_pkg.sv
rtl/notch/bg_notch_cos_pkg.sv
rtl/notch/bg_notch_store.sv
rtl/notch/bg_notch_lms.sv
rtl/notch/bg_notch_cos.sv
rtl/notch/bg_notch_sect.sv
rtl/notch/bg_notch_stack_pkg.sv
rtl/notch/bg_notch_poly.sv
rtl/notch/bg_notch_cubic.sv
rtl/notch/bg_notch_dly.sv
rtl/notch/bg_notch.sv
rtl/fe/bg_fe_dc.sv
rtl/fe/bg_fe_mix.sv
rtl/fe/bg_fe_fir.sv
rtl/fe/bg_fe.sv
rtl/sched/bg_sched_pkg.sv
rtl/sched/bg_sched_arb.sv
rtl/sched/bg_sched_upd.sv
rtl/sched/bg_sched_commit.sv
rtl/sched/bg_sched_slots.sv
rtl/sched/bg_sched_pipe.sv
rtl/sched/bg_sched_queue.sv
rtl/sched/bg_sched.sv
rtl/xrate/bg_xrate_cfg.sv
rtl/xrate/bg_xrate_int.sv
rtl/xrate/bg_xrate_amp.sv
rtl/xrate/bg_xrate_decide.sv
rtl/xrate/bg_xrate_cancel.sv
rtl/xrate/bg_xrate.sv
rtl/acq/bg_acq_pkg.sv
rtl/acq/bg_acq_null.sv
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
rtl/track/bg_track_pkg.sv
rtl/track/bg_track_mul.sv
rtl/track/bg_track_log.sv
rtl/track/bg_track_notch.sv
rtl/track/bg_track_token.sv
rtl/track/bg_track_combine.sv
rtl/track/bg_track_pulse.sv
rtl/track/bg_track_loop.sv
rtl/track/bg_track_group.sv
rtl/track/bg_track_null_pkg.sv
rtl/track/bg_track_null_schedule.sv
rtl/track/bg_track_null_norm.sv
rtl/track/bg_track_null_sig.sv
rtl/track/bg_track_null.sv
rtl/track/bg_track_settings.sv
rtl/track/bg_track_weights.sv
rtl/track/bg_track_store.sv
rtl/track/bg_track.sv
rtl/ppm/bg_ppm_pkg.sv
rtl/ppm/bg_ppm.sv
rtl/ecd/bg_ecd_tbl_pkg.sv
rtl/ecd/bg_ecd_pkg.sv
rtl/ecd/bg_ecd_acc.sv
rtl/ecd/bg_ecd_point.sv
rtl/ecd/bg_ecd_refit.sv
rtl/ecd/bg_ecd_group.sv
rtl/ecd/bg_ecd.sv
rtl/host/bg_host_pkg.sv
rtl/host/bg_host_axil.sv
rtl/host/bg_host_regs.sv
rtl/host/bg_host_acq.sv
rtl/host/bg_host_irq.sv
rtl/host/bg_host_commit.sv
rtl/host/bg_host_slot.sv
rtl/host/bg_host_status.sv
rtl/host/bg_host_wgt.sv
rtl/host/bg_host_null.sv
rtl/host/bg_host_ring_ptr.sv
rtl/host/bg_host_ring.sv
rtl/host/bg_host.sv
rtl/null/bg_null_pkg.sv
rtl/null/bg_null_mul.sv
rtl/null/bg_null_gate.sv
rtl/null/bg_null_cov.sv
rtl/null/bg_null_engine.sv
rtl/null/bg_null_pub.sv
rtl/null/bg_null.sv
rtl/top/bg_top.sv
