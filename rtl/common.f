rtl/pkg/hv_pkg.sv
rtl/common/hv_fifo.sv
rtl/common/hv_ram_1p.sv
rtl/common/hv_ram_1r1w.sv
rtl/common/hv_rst_sync.sv
rtl/common/hv_rr_arb.sv
rtl/common/hv_sptab.sv
rtl/common/hv_coefbuf.sv
