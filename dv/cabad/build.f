-f rtl/hv_cabad.f
dv/cabad/tb_cabad.sv
-f dv/cover/cover.f
