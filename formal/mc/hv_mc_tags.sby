# ============================================================================
# hv_mc_tags.sby : reference cache hits stay in their context
# ============================================================================

[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -I rtl/include --top hv_mc_tags_formal hv_pkg.sv hv_mc_pkg.sv hv_ram_1r1w.sv hv_mc_cache_sweep.sv hv_mc_cache_tags.sv hv_mc_tags_formal.sv
prep -top hv_mc_tags_formal

[files]
rtl/include/hv_assert.svh ../../rtl/include/hv_assert.svh
hv_pkg.sv ../../build/formal/hv_pkg.sv
hv_mc_pkg.sv ../../build/formal/hv_mc_pkg.sv
hv_ram_1r1w.sv ../../rtl/common/hv_ram_1r1w.sv
hv_mc_cache_sweep.sv ../../rtl/rstage/hv_mc_cache_sweep.sv
hv_mc_cache_tags.sv ../../rtl/rstage/hv_mc_cache_tags.sv
hv_mc_tags_formal.sv
