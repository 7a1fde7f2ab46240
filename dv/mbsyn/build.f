-f rtl/hv_mbsyn.f
dv/common/hv_dump_pkg.sv
dv/mbsyn/tb_mbsyn.sv
+incdir+dv/estage
