-f rtl/hv_picmgr.f
+incdir+dv/common
dv/common/hv_axil_if.sv
dv/common/hv_tb_pkg.sv
dv/bsfe/tb_bsfe_mem.sv
dv/picmgr/tb_picmgr.sv
-f dv/cover/cover.f
