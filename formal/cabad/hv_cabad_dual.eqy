# ============================================================================
# hv_cabad_dual.eqy : two-bin datapath against two single-bin steps
# ============================================================================

[options]

[gold]
read_slang -DSYNTHESIS -I ../../rtl/include --top hv_cabad_pair ../../rtl/pkg/hv_pkg.sv ../../rtl/estage/hv_cabad_pkg.sv ../../rtl/estage/hv_cabad_bin.sv hv_cabad_pair_domain.sv hv_cabad_pair_gold.sv
prep -top hv_cabad_pair
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS -I ../../rtl/include --top hv_cabad_pair ../../rtl/pkg/hv_pkg.sv ../../rtl/estage/hv_cabad_pkg.sv ../../rtl/estage/hv_cabad_dual.sv hv_cabad_pair_domain.sv hv_cabad_pair_gate.sv
prep -top hv_cabad_pair
memory_map
opt_clean

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
