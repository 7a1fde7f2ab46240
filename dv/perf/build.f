-f rtl/hv_top.f
+incdir+dv/common
dv/common/hv_axil_if.sv
dv/common/hv_tb_pkg.sv
dv/common/hv_axi_dram.sv
dv/perf/tb_perf_pkg.sv
dv/perf/tb_perf.sv
