-f rtl/common.f
rtl/top/hv_top.sv
