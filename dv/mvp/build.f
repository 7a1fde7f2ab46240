+define+WITH_MVP
-Idv/mbsyn
-f rtl/hv_mbsyn.f
rtl/estage/hv_mvp_pred.sv
rtl/estage/hv_mvp_bs.sv
rtl/estage/hv_mvp_mem.sv
rtl/estage/hv_mvp.sv
dv/mbsyn/tb_mbsyn.sv
