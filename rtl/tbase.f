rtl/bg_pkg.sv
-f rtl/lib.f
rtl/tbase/bg_tbase_tod.sv
rtl/tbase/bg_tbase_pps.sv
rtl/tbase/bg_tbase.sv
