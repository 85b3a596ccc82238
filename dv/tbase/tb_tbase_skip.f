-f rtl/tbase.f
dv/tbase/tbase_model.cpp
dv/tbase/tb_tbase_core.sv
dv/tbase/tb_tbase_skip.sv
