-f rtl/hv_mvp.f
dv/common/hv_dump_pkg.sv
dv/mvp/tb_mvp_direct.sv
