# Ring writer pointer logic with the 32-bit indices of the design, four bursts in flight and
# ring sizes 1 to 20: unbounded proof by k-induction (smtbmc), induction length 10
[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS --top fv_ring_ptr_top -G IDX_W=32 -G SIZE_MAX=20 bg_host_ring_ptr.sv fv_ring_ptr_check.sv fv_ring_ptr_top.sv
prep -top fv_ring_ptr_top

[files]
../../rtl/host/bg_host_ring_ptr.sv
fv_ring_ptr_check.sv
fv_ring_ptr_top.sv
