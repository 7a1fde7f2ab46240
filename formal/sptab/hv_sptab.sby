# ============================================================================
# hv_sptab.sby : allocation and release of slice parameter entries
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I rtl/include --top hv_sptab_formal hv_pkg.sv hv_ram_1r1w.sv hv_rr_arb.sv hv_sptab.sv hv_sptab_formal.sv
prep -top hv_sptab_formal

[files]
rtl/include/hv_assert.svh ../../rtl/include/hv_assert.svh
hv_pkg.sv ../../build/formal/hv_pkg.sv
hv_ram_1r1w.sv ../../rtl/common/hv_ram_1r1w.sv
hv_rr_arb.sv ../../rtl/common/hv_rr_arb.sv
hv_sptab.sv ../../rtl/common/hv_sptab.sv
hv_sptab_formal.sv
