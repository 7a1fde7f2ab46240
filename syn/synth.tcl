# ============================================================================
# synth.tcl : Yosys synthesis of one build to ASAP7 cells
# ============================================================================

set top      $::env(HV_TOP)
set flist    $::env(HV_FLIST)
set out      $::env(HV_OUT)
set cell_lib $::env(HV_CELL_LIBS)
set seq_lib  $::env(HV_SEQ_LIB)
set ram_lib  $::env(HV_RAM_LIBS)
set period   $::env(HV_PERIOD_PS)
set units    {}
if {[info exists ::env(HV_BLACKBOX)]} {
  set units $::env(HV_BLACKBOX)
}

set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set max_bits 4096

# ============================================================================
# Read
# ============================================================================

# Cells and macros as black boxes, so that port directions are known
foreach lib [concat $cell_lib $ram_lib] {
  yosys read_liberty -lib $lib
}
# Units synthesized on their own are left as black boxes of the top level
set bb_args {}
foreach unit $units {
  lappend bb_args --blackboxed-module $unit
}
yosys read_slang -DSYNTHESIS -DHV_ASAP7 -I rtl/include -f $flist --top $top {*}$bb_args
yosys hierarchy -check -top $top

# ============================================================================
# Coarse synthesis and the memory check
# ============================================================================

yosys synth -top $top -flatten -run begin:fine

# Every array over the macro threshold must sit behind a RAM wrapper. An
# array with several ports is a register file and stays in flip-flops.
yosys tee -q -o $out/memories.il dump t:\$mem_v2
set fh [open $out/memories.il r]
set big {}
set name ""
array set par {}
while {[gets $fh line] >= 0} {
  set line [string trim $line]
  if {[regexp {^cell \S+ (\S+)} $line -> cell]} {
    set name $cell
    array unset par
  } elseif {[regexp {^parameter \\(\w+) (\S+)} $line -> key value]} {
    set par($key) $value
  } elseif {$line eq "end" && $name ne ""} {
    set bits [expr {$par(WIDTH) * $par(SIZE)}]
    if {$bits > $max_bits} {
      lappend big [format "%-60s %5d x %-5d %7d bits  %d read, %d write ports" \
        $name $par(WIDTH) $par(SIZE) $bits $par(RD_PORTS) $par(WR_PORTS)]
    }
    set name ""
  }
}
close $fh
set fh [open $out/memories.txt w]
foreach entry $big {
  puts $fh $entry
}
close $fh

# ============================================================================
# Fine synthesis and mapping
# ============================================================================

yosys synth -top $top -flatten -noabc -run fine:check
yosys opt_clean -purge

set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
set lib_args {}
foreach lib $cell_lib {
  lappend lib_args -liberty $lib
}

# The drive and load in the constraint file make ABC buffer and size
set fh [open $out/abc.constr w]
puts $fh "set_driving_cell BUFx2_ASAP7_75t_R"
puts $fh "set_load 3.0"
close $fh

# The x4 flip-flops are left for sizing after placement
# Flip-flops take the names of the registers they hold, for the path report
yosys rename -wire -suffix _reg t:\$_*DFF*

yosys dfflibmap -liberty $seq_lib {*}$dont_use_args -dont_use DFFHQx4* -dont_use DFFLQx4*
yosys opt -undriven
yosys abc -D $period -constr $out/abc.constr {*}$lib_args {*}$dont_use_args
yosys setundef -zero
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys insbuf -buf BUFx2_ASAP7_75t_R A Y
yosys opt_clean -purge
yosys check -assert

# ============================================================================
# Reports and netlist
# ============================================================================

set stat_args {}
foreach lib [concat $cell_lib $ram_lib] {
  lappend stat_args -liberty $lib
}
yosys tee -q -o $out/stat.txt stat {*}$stat_args
# The black-box import carries parameters, some of them genvars of the
# unit, which the unit netlists do not declare
foreach unit $units {
  yosys tee -q -o $out/params.il dump t:$unit
  set fh [open $out/params.il r]
  set names {}
  while {[gets $fh line] >= 0} {
    if {[regexp {^\s*parameter \\(\S+) } $line -> name]} {
      lappend names $name
    }
  }
  close $fh
  foreach name [lsort -unique $names] {
    yosys setparam -unset $name t:$unit
  }
}

yosys write_verilog -noattr -noexpr -nohex -nodec $out/$top.v

# Port-only modules stand in for units whose own run left no netlist
foreach unit $units {
  yosys select =$unit
  yosys write_verilog -noattr -blackboxes -selected $out/stub_$unit.v
  yosys select -clear
}
yosys log "synth: $top written"
