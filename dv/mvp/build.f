+define+WITH_MVP
-Idv/mbsyn
-f rtl/hv_mbsyn.f
rtl/estage/hv_mvp_pkg.sv
rtl/estage/hv_mvp_recip.sv
rtl/estage/hv_mvp_scale.sv
rtl/estage/hv_mvp_pred.sv
rtl/estage/hv_mvp_walk.sv
rtl/estage/hv_mvp_bs.sv
rtl/estage/hv_mvp_spatial.sv
rtl/estage/hv_mvp_rec.sv
rtl/estage/hv_mvp_lists.sv
rtl/estage/hv_mvp_ahead.sv
rtl/estage/hv_mvp_wr.sv
rtl/estage/hv_mvp_mem.sv
rtl/estage/hv_mvp_temporal.sv
rtl/estage/hv_mvp_weight.sv
rtl/estage/hv_mvp_direct.sv
rtl/estage/hv_mvp_out.sv
rtl/estage/hv_mvp.sv
dv/mbsyn/tb_mbsyn.sv
+incdir+dv/estage
