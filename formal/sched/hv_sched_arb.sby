# ============================================================================
# hv_sched_arb.sby : bounded wait of a backlogged context in the arbiter
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I rtl/include --top hv_sched_arb_formal hv_pkg.sv hv_sched_pkg.sv hv_sched_arb.sv hv_sched_arb_formal.sv
prep -top hv_sched_arb_formal

[files]
rtl/include/hv_assert.svh ../../rtl/include/hv_assert.svh
hv_pkg.sv ../../build/formal/hv_pkg.sv
hv_sched_pkg.sv ../../build/formal/hv_sched_pkg.sv
hv_sched_arb.sv ../../rtl/sched/hv_sched_arb.sv
hv_sched_arb_formal.sv
