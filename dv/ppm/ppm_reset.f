-f rtl/ppm.f
dv/ppm/tb_bg_ppm.sv
dv/ppm/tb_ppm_reset.sv
