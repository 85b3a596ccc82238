rtl/host/bg_host_ring_ptr.sv
dv/formal/fv_ring_ptr_check.sv
dv/formal/fv_ring_ptr_top.sv
dv/formal/tb_ring_ptr.sv
