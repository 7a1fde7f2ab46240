-f rtl/hv_dbf.f
dv/dbf/tb_dbf.sv
-f dv/cover/cover.f
