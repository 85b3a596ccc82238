-f rtl/xrate.f
dv/xrate/tb_xrate.sv
dv/xrate/tb_xrate_pair.sv
dv/xrate/tb_xrate_ratio.sv
dv/xrate/tb_xrate_second.sv
dv/xrate/tb_xrate_same_id.sv
dv/xrate/tb_xrate_disable.sv
dv/xrate/tb_xrate_random.sv
dv/xrate/tb_xrate_burst.sv
dv/xrate/tb_xrate_reset.sv
dv/xrate/tb_xrate_random_seed2.sv
dv/xrate/tb_xrate_dense.sv
dv/xrate/tb_xrate_hold.sv
dv/xrate/tb_xrate_token.sv
dv/xrate/tb_xrate_flip.sv
dv/xrate/tb_xrate_limit.sv
dv/xrate/tb_xrate_parity.sv
dv/xrate/tb_xrate_pending.sv
dv/xrate/tb_xrate_lock.sv
dv/xrate/tb_xrate_stale.sv
dv/xrate/tb_xrate_early.sv
dv/xrate/tb_xrate_mixed.sv
dv/xrate/tb_xrate_remeasure.sv
dv/xrate/tb_xrate_order.sv
dv/xrate/tb_xrate_gri.sv
dv/xrate/tb_xrate_heldlimit.sv
dv/xrate/tb_xrate_clamp.sv
