-f rtl/null.f
dv/null/tb_null_order.sv
