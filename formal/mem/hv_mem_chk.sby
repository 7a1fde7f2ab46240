# ============================================================================
# hv_mem_chk.sby : order and windows of hv_mem requests
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I rtl/include --top hv_mem_chk_formal hv_pkg.sv hv_rr_arb.sv hv_mem_pkg.sv hv_mem_chk.sv hv_mem_chk_formal.sv
prep -top hv_mem_chk_formal

[files]
rtl/include/hv_assert.svh ../../rtl/include/hv_assert.svh
hv_pkg.sv ../../build/formal/hv_pkg.sv
hv_rr_arb.sv ../../rtl/common/hv_rr_arb.sv
hv_mem_pkg.sv ../../rtl/mem/hv_mem_pkg.sv
hv_mem_chk.sv ../../rtl/mem/hv_mem_chk.sv
hv_mem_chk_formal.sv
