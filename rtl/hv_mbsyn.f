-f rtl/common.f
rtl/estage/hv_mbsyn_pkg.sv
rtl/estage/hv_mbsyn_nb.sv
rtl/estage/hv_mbsyn_expg.sv
rtl/estage/hv_mbsyn_elem.sv
rtl/estage/hv_mbsyn_pred.sv
rtl/estage/hv_mbsyn_res.sv
rtl/estage/hv_mbsyn_rec.sv
rtl/estage/hv_mbsyn_intra.sv
rtl/estage/hv_mbsyn_pcm.sv
rtl/estage/hv_mbsyn_type.sv
rtl/estage/hv_mbsyn_own.sv
rtl/estage/hv_mbsyn_mb.sv
rtl/estage/hv_mbsyn_out.sv
rtl/estage/hv_estage_save.sv
rtl/estage/hv_mbsyn_pos.sv
rtl/estage/hv_mbsyn_seq.sv
rtl/estage/hv_mbsyn.sv
