-f rtl/hv_cavlc.f
dv/cavlc/tb_cavlc.sv
-f dv/cover/cover.f
