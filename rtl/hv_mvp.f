-f rtl/common.f
rtl/estage/hv_mbsyn_pkg.sv
rtl/estage/hv_mvp_pred.sv
rtl/estage/hv_mvp_bs.sv
rtl/estage/hv_mvp_mem.sv
rtl/estage/hv_mvp.sv
