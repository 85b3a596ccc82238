rtl/bg_pkg.sv
-f rtl/lib.f
rtl/null/bg_null_pkg.sv
rtl/null/bg_null_mul.sv
rtl/null/bg_null_gate.sv
rtl/null/bg_null_cov.sv
rtl/null/bg_null_engine.sv
rtl/null/bg_null_pub.sv
rtl/null/bg_null.sv
