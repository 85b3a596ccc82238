rtl/bg_pkg.sv
rtl/host/bg_host_pkg.sv
rtl/lib/bg_ram_tp.sv
rtl/lib/bg_fifo.sv
rtl/host/bg_host_ring_ptr.sv
rtl/host/bg_host_ring.sv
dv/formal/fv_ring_check.sv
dv/formal/fv_ring_top.sv
dv/formal/tb_ring.sv
