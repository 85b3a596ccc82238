rtl/bg_pkg.sv
-f rtl/lib.f
rtl/tbase/bg_tbase_tod.sv
rtl/tbase/bg_tbase_pps.sv
rtl/tbase/bg_tbase.sv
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
rtl/sched/bg_sched.sv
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
rtl/track/bg_track_pulse.sv
rtl/track/bg_track_group.sv
rtl/track/bg_track.sv
rtl/ecd/bg_ecd_tbl_pkg.sv
rtl/ecd/bg_ecd_pkg.sv
rtl/ecd/bg_ecd_point.sv
rtl/ecd/bg_ecd_group.sv
rtl/ecd/bg_ecd.sv
rtl/host/bg_host_pkg.sv
rtl/host/bg_host_axil.sv
rtl/host/bg_host_regs.sv
rtl/host/bg_host_irq.sv
rtl/host/bg_host_commit.sv
rtl/host/bg_host_slot.sv
rtl/host/bg_host_status.sv
rtl/host/bg_host_ring_ptr.sv
rtl/host/bg_host_ring.sv
rtl/host/bg_host.sv
rtl/top/bg_top.sv
