-f rtl/host.f
+incdir+dv/host
dv/host/tb_host_regs_reduced.sv
dv/host/host_model.cpp
