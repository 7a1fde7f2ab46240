-f rtl/hv_sched.f
rtl/regs/hv_regs.sv
+incdir+dv/common
+incdir+dv/sched
dv/common/hv_axil_if.sv
dv/common/hv_tb_pkg.sv
dv/sched/tb_sched_pkg.sv
dv/sched/tb_sched_estage.sv
dv/sched/tb_sched_mem.sv
dv/sched/tb_sched.sv
-f dv/cover/cover.f
formal/sched/hv_sched_arb_sva.sv
