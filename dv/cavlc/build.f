-f rtl/hv_cavlc.f
dv/cavlc/tb_cavlc.sv
