rtl/bg_pkg.sv
-f rtl/lib.f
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
