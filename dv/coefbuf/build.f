rtl/pkg/hv_pkg.sv
rtl/common/hv_ram_1r1w.sv
rtl/common/hv_coefbuf.sv
dv/coefbuf/tb_coefbuf.sv
formal/coefbuf/hv_coefbuf_sva.sv
