rtl/bg_pkg.sv
-f rtl/lib.f
rtl/ecd/bg_ecd_tbl_pkg.sv
rtl/ecd/bg_ecd_pkg.sv
rtl/ecd/bg_ecd_acc.sv
rtl/ecd/bg_ecd_point.sv
rtl/ecd/bg_ecd_refit.sv
rtl/ecd/bg_ecd_group.sv
rtl/ecd/bg_ecd.sv
