-f rtl/hv_mc.f
dv/mc/tb_mc.sv
