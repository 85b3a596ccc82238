-f rtl/host.f
+incdir+dv/host
dv/host/tb_host_ring.sv
dv/host/host_model.cpp
