-f rtl/track.f
dv/track/tb_bg_track.sv
dv/track/tb_track_switch_coast.sv
