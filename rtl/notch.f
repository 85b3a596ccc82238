-f rtl/lib.f
rtl/bg_pkg.sv
rtl/notch/bg_notch_pkg.sv
rtl/notch/bg_notch_cos_pkg.sv
rtl/notch/bg_notch_store.sv
rtl/notch/bg_notch_lms.sv
rtl/notch/bg_notch_cos.sv
rtl/notch/bg_notch_sect.sv
rtl/notch/bg_notch_stack_pkg.sv
rtl/notch/bg_notch_poly.sv
rtl/notch/bg_notch_cubic.sv
rtl/notch/bg_notch_dly.sv
rtl/notch/bg_notch.sv
