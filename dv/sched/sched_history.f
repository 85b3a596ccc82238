-f rtl/sched.f
dv/sched/sched_model.cpp
dv/sched/tb_sched_core.sv
dv/sched/tb_sched_history.sv
