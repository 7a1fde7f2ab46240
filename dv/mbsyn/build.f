-f rtl/hv_mbsyn.f
dv/mbsyn/tb_mbsyn.sv
+incdir+dv/estage
