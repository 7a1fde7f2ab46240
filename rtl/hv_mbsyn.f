-f rtl/common.f
rtl/estage/hv_mbsyn_pkg.sv
rtl/estage/hv_mbsyn_nb.sv
rtl/estage/hv_mbsyn_expg.sv
rtl/estage/hv_mbsyn_save.sv
rtl/estage/hv_mbsyn.sv
