rtl/bg_pkg.sv
-f rtl/lib.f
rtl/host/bg_host_pkg.sv
rtl/host/bg_host_axil.sv
rtl/host/bg_host_regs.sv
rtl/host/bg_host_acq.sv
rtl/host/bg_host_irq.sv
rtl/host/bg_host_commit.sv
rtl/host/bg_host_slot.sv
rtl/host/bg_host_status.sv
rtl/host/bg_host_wgt.sv
rtl/host/bg_host_null.sv
rtl/host/bg_host_ring_ptr.sv
rtl/host/bg_host_ring.sv
rtl/host/bg_host.sv
