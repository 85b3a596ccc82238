-f rtl/lib.f
dv/formal/fv_queue_check.sv
dv/formal/fv_queue_top.sv
dv/formal/tb_queue_core.sv
dv/formal/tb_queue_flop5.sv
