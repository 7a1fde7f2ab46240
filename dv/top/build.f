-f rtl/hv_top.f
+incdir+dv/common
+incdir+dv/top
dv/common/hv_axil_if.sv
dv/common/hv_tb_pkg.sv
dv/common/hv_axi_dram.sv
dv/top/tb_top_pkg.sv
dv/top/tb_top.sv
dv/mc/hv_mc_monitor.sv
