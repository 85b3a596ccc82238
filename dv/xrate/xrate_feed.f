-f rtl/xrate.f
dv/xrate/tb_xrate_feed.sv
