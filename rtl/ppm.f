rtl/bg_pkg.sv
-f rtl/lib.f
rtl/ppm/bg_ppm_pkg.sv
rtl/ppm/bg_ppm.sv
