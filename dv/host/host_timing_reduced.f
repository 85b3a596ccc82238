-f rtl/host.f
+incdir+dv/host
dv/host/tb_host_timing.sv
dv/host/tb_host_timing_reduced.sv
dv/host/host_model.cpp
