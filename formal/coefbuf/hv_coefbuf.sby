# ============================================================================
# hv_coefbuf.sby : order, overflow and stall of hv_coefbuf at two slots
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I rtl/include --top hv_coefbuf_formal hv_pkg.sv hv_ram_1r1w.sv hv_coefbuf.sv hv_coefbuf_formal.sv
prep -top hv_coefbuf_formal
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
rtl/include/hv_assert.svh ../../rtl/include/hv_assert.svh
hv_pkg.sv ../../build/formal/hv_pkg.sv
hv_ram_1r1w.sv ../../rtl/common/hv_ram_1r1w.sv
hv_coefbuf.sv ../../rtl/common/hv_coefbuf.sv
hv_coefbuf_formal.sv
