# ============================================================================
# hv_estage_port.sby : every save write request gets exactly its beats
# ============================================================================

[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -I rtl/include rtl/pkg/hv_pkg.sv rtl/estage/hv_estage_pkg.sv rtl/estage/hv_estage_port.sv hv_estage_port_fv.sv --top hv_estage_port_fv
prep -top hv_estage_port_fv

[files]
rtl/include/hv_assert.svh ../../rtl/include/hv_assert.svh
rtl/pkg/hv_pkg.sv ../../rtl/pkg/hv_pkg.sv
rtl/estage/hv_estage_pkg.sv ../../rtl/estage/hv_estage_pkg.sv
rtl/estage/hv_estage_port.sv ../../rtl/estage/hv_estage_port.sv
hv_estage_port_fv.sv
