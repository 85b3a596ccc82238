# bg_fifo as the scheduler's job queue: unbounded proof (abc pdr) at 4 and 5 entries,
# in flops and RAM-backed (FLOP_MAX_DEPTH lowered below the depth), with a 4-bit payload
[tasks]
flop4
flop5
ram4
ram5

[options]
mode prove

[engines]
abc pdr

[script]
flop4: read_slang -DFORMAL -DSYNTHESIS --top fv_queue_top -G DEPTH=4 -G FLOP_MAX_DEPTH=16 -G WIDTH=4 bg_ram_tp.sv bg_fifo.sv fv_queue_check.sv fv_queue_top.sv
flop5: read_slang -DFORMAL -DSYNTHESIS --top fv_queue_top -G DEPTH=5 -G FLOP_MAX_DEPTH=16 -G WIDTH=4 bg_ram_tp.sv bg_fifo.sv fv_queue_check.sv fv_queue_top.sv
ram4: read_slang -DFORMAL -DSYNTHESIS --top fv_queue_top -G DEPTH=4 -G FLOP_MAX_DEPTH=2 -G WIDTH=4 bg_ram_tp.sv bg_fifo.sv fv_queue_check.sv fv_queue_top.sv
ram5: read_slang -DFORMAL -DSYNTHESIS --top fv_queue_top -G DEPTH=5 -G FLOP_MAX_DEPTH=2 -G WIDTH=4 bg_ram_tp.sv bg_fifo.sv fv_queue_check.sv fv_queue_top.sv
prep -top fv_queue_top

[files]
../../rtl/lib/bg_ram_tp.sv
../../rtl/lib/bg_fifo.sv
fv_queue_check.sv
fv_queue_top.sv
