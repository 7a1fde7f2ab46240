-f rtl/hv_estage.f
dv/bsfe/tb_bsfe_mem.sv
dv/common/hv_dump_pkg.sv
dv/estage/tb_estage.sv
+incdir+dv/estage
-f dv/cover/cover.f
