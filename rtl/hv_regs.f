-f rtl/common.f
rtl/regs/hv_regs.sv
