rtl/bg_pkg.sv
-f rtl/lib.f
rtl/sched/bg_sched_pkg.sv
rtl/sched/bg_sched_arb.sv
rtl/sched/bg_sched_slots.sv
rtl/sched/bg_sched_queue.sv
dv/formal/fv_sched_check.sv
dv/formal/fv_sched_top.sv
dv/formal/tb_sched_queue_core.sv
dv/formal/tb_sched_queue5.sv
