rtl/bg_pkg.sv
-f rtl/lib.f
rtl/sched/bg_sched_pkg.sv
rtl/sched/bg_sched_arb.sv
rtl/sched/bg_sched_upd.sv
rtl/sched/bg_sched_commit.sv
rtl/sched/bg_sched_slots.sv
rtl/sched/bg_sched_pipe.sv
rtl/sched/bg_sched_queue.sv
rtl/sched/bg_sched.sv
