-f rtl/common.f
rtl/rstage/hv_mc_pkg.sv
rtl/rstage/hv_mc_front.sv
rtl/rstage/hv_mc_fill.sv
rtl/rstage/hv_mc_cache_sweep.sv
rtl/rstage/hv_mc_cache_tags.sv
rtl/rstage/hv_mc_cache_read.sv
rtl/rstage/hv_mc_cache.sv
rtl/rstage/hv_mc_interp.sv
rtl/rstage/hv_mc_weight.sv
rtl/rstage/hv_mc_out.sv
rtl/rstage/hv_mc.sv
