# ============================================================================
# elab.tcl : structural checks of the whole design
# ============================================================================

yosys -import

set top  $::env(HV_TOP)
set flist $::env(HV_FLIST)

read_slang -DSYNTHESIS -I rtl/include -f $flist --top $top
hierarchy -check -top $top
proc
flatten
opt_clean

# Latches: none is intended anywhere in the design
set latches [llength [get_cells -hier t:\$dlatch t:\$adlatch t:\$dlatchsr]]
if {$latches != 0} {
  select -list t:\$dlatch t:\$adlatch t:\$dlatchsr
  error "elab: $latches latch cells in $top"
}

# Combinational loops, undriven and multiply driven nets
check -assert -noinit
puts "elab: $top clean"
