# ============================================================================
# hv_fifo.sby : order, overflow and stall of hv_fifo
# ============================================================================

[tasks]
flop
ram

[options]
mode prove

[engines]
abc pdr

[script]
flop: read_slang -DSYNTHESIS -I rtl/include --top hv_fifo_formal -G WIDTH=8 -G DEPTH=2 hv_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_fifo_formal.sv
ram: read_slang -DSYNTHESIS -I rtl/include --top hv_fifo_formal -G WIDTH=1025 -G DEPTH=4 hv_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_fifo_formal.sv
prep -top hv_fifo_formal

[files]
rtl/include/hv_assert.svh ../../rtl/include/hv_assert.svh
hv_pkg.sv ../../build/formal/hv_pkg.sv
hv_ram_1r1w.sv ../../rtl/common/hv_ram_1r1w.sv
hv_fifo.sv ../../rtl/common/hv_fifo.sv
hv_fifo_formal.sv
