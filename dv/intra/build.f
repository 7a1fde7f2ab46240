-f rtl/hv_intra.f
dv/rstage/tb_recon_ref_pkg.sv
dv/common/hv_rbench_pkg.sv
dv/intra/tb_intra.sv
-f dv/cover/cover.f
