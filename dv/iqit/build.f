-f rtl/hv_iqit.f
dv/rstage/tb_recon_ref_pkg.sv
dv/common/hv_rbench_pkg.sv
dv/iqit/tb_iqit.sv
-f dv/cover/cover.f
