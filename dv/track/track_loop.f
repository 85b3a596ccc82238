-f rtl/track.f
dv/track/tb_track_loop.sv
