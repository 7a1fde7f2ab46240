-f rtl/hv_mc.f
dv/mc/tb_mc.sv
-f dv/cover/cover.f
