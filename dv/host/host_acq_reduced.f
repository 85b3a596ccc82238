-f rtl/host.f
+incdir+dv/host
dv/host/tb_host_acq.sv
dv/host/tb_host_acq_reduced.sv
dv/host/host_model.cpp
