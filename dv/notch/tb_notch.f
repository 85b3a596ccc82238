-f rtl/notch.f
dv/notch/tb_notch.sv
