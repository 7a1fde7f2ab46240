# ============================================================================
# elab.tcl : structural checks of one build
# ============================================================================

set top   $::env(HV_TOP)
set flist $::env(HV_FLIST)

yosys read_slang -DSYNTHESIS -I rtl/include -f $flist --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# Latches: none is intended anywhere in the design
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Combinational loops, undriven and multiply driven nets
yosys check -assert -noinit
yosys log "elab: $top clean"
