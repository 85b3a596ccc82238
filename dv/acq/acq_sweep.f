-f dv/acq/acq_tb.f
dv/acq/tb_acq_sweep.sv
