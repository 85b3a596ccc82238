# Scheduler admission and job queue: the channels and arbiter of 4 slots and the job queue with
# its free count (4 or 5 entries, token reserve 1), behind a pipeline of the specified latency;
# unbounded proof by k-induction (smtbmc), induction length 10
[tasks]
d4
d5

[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
d4: read_slang -DFORMAL -DSYNTHESIS --top fv_sched_top -G DEPTH=4 -G RESERVE=1 bg_pkg.sv bg_ram_tp.sv bg_fifo.sv bg_sched_pkg.sv bg_sched_arb.sv bg_sched_slots.sv bg_sched_queue.sv fv_sched_check.sv fv_sched_top.sv
d5: read_slang -DFORMAL -DSYNTHESIS --top fv_sched_top -G DEPTH=5 -G RESERVE=1 bg_pkg.sv bg_ram_tp.sv bg_fifo.sv bg_sched_pkg.sv bg_sched_arb.sv bg_sched_slots.sv bg_sched_queue.sv fv_sched_check.sv fv_sched_top.sv
prep -top fv_sched_top

[files]
../../rtl/bg_pkg.sv
../../rtl/lib/bg_ram_tp.sv
../../rtl/lib/bg_fifo.sv
../../rtl/sched/bg_sched_pkg.sv
../../rtl/sched/bg_sched_arb.sv
../../rtl/sched/bg_sched_slots.sv
../../rtl/sched/bg_sched_queue.sv
fv_sched_check.sv
fv_sched_top.sv
