rtl/pkg/hv_pkg.sv
rtl/common/hv_ram_1r1w.sv
rtl/common/hv_fifo.sv
dv/fifo/tb_fifo.sv
formal/fifo/hv_fifo_sva.sv
