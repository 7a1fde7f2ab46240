-f rtl/hv_sched.f
rtl/regs/hv_regs.sv
dv/sched_smoke/tb_sched_smoke.sv
-f dv/cover/cover.f
