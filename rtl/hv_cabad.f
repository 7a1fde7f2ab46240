-f rtl/common.f
rtl/estage/hv_cabad_pkg.sv
rtl/estage/hv_cabad_init_tab.sv
rtl/estage/hv_cabad_bin.sv
rtl/estage/hv_cabad_dual.sv
rtl/estage/hv_cabad_engine.sv
rtl/estage/hv_cabad_resctl.sv
rtl/estage/hv_cabad_binctl.sv
rtl/estage/hv_cabad_req.sv
rtl/estage/hv_cabad_next.sv
rtl/estage/hv_cabad_seq.sv
rtl/estage/hv_cabad_cache.sv
rtl/estage/hv_cabad_store.sv
rtl/estage/hv_cabad_ctxinit.sv
rtl/estage/hv_cabad_coef.sv
rtl/estage/hv_cabad_save.sv
rtl/estage/hv_cabad.sv
