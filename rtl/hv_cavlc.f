-f rtl/common.f
rtl/estage/hv_cavlc_tab_pkg.sv
rtl/estage/hv_cavlc.sv
