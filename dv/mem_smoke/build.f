--output-split 20000
-f rtl/hv_mem.f
dv/mem_smoke/tb_mem_smoke_slave.sv
dv/mem_smoke/tb_mem_smoke.sv
-f dv/cover/cover.f
