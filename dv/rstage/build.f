-f rtl/hv_rstage.f
dv/rstage/tb_recon_ref_pkg.sv
dv/common/hv_rbench_pkg.sv
dv/rstage/tb_rstage.sv
-f dv/cover/cover.f
