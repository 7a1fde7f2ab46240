# ============================================================================
# hv_dbf_inq.sby : order, overflow and stall of the R-to-D buffer
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I rtl/include --top hv_dbf_inq_formal hv_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_dbf_pkg.sv hv_dbf_inq.sv hv_dbf_inq_formal.sv
prep -top hv_dbf_inq_formal

[files]
rtl/include/hv_assert.svh ../../rtl/include/hv_assert.svh
hv_pkg.sv ../../build/formal/hv_pkg.sv
hv_ram_1r1w.sv ../../rtl/common/hv_ram_1r1w.sv
hv_fifo.sv ../../rtl/common/hv_fifo.sv
hv_dbf_pkg.sv ../../rtl/dstage/hv_dbf_pkg.sv
hv_dbf_inq.sv ../../rtl/dstage/hv_dbf_inq.sv
hv_dbf_inq_formal.sv
