-f rtl/hv_mvp.f
dv/mvp/tb_mvp_direct.sv
