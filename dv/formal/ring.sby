# Whole ring writer as built (8-record FIFO, ring sizes 1 to 20, 32-bit indices, 4 bursts)
# with a free AXI slave: unbounded proof by k-induction of length 4 (smtbmc)
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS --top fv_ring_top -G SIZE_MAX=20 bg_pkg.sv bg_host_pkg.sv bg_ram_tp.sv bg_fifo.sv bg_host_ring_ptr.sv bg_host_ring.sv fv_ring_check.sv fv_ring_top.sv
prep -top fv_ring_top

[files]
../../rtl/bg_pkg.sv
../../rtl/host/bg_host_pkg.sv
../../rtl/lib/bg_ram_tp.sv
../../rtl/lib/bg_fifo.sv
../../rtl/host/bg_host_ring_ptr.sv
../../rtl/host/bg_host_ring.sv
fv_ring_check.sv
fv_ring_top.sv
