-f rtl/tbase.f
dv/tbase/tb_tbase_finecode.sv
