# ============================================================================
# check.tcl : routing, DRC and two-corner timing of a layout
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

set unit    $::env(HV_UNIT)
set reports $::env(REPORTS_DIR)
set results $::env(RESULTS_DIR)
set out     [open $::env(HV_WORK)/result.txt w]
set fails   {}

proc record {line} {
  global out
  puts $out $line
  puts $line
}

load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

# ============================================================================
# Cells and area
# ============================================================================

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set cells 0
set area  0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master isEndCap] || [string match TAPCELL* [$master getName]]} {
    continue
  }
  if {[string match DECAP* [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
record [format "pnr: %s cells %d area %.1f um2" $unit $cells $area]

# ============================================================================
# Routing
# ============================================================================

# A net with one pin, such as an unused output, needs no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial]} {
    continue
  }
  set pins [expr {[$net getITermCount] + [$net getBTermCount]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 10} {
      puts "unrouted [$net getName]"
    }
  }
}
record "pnr: $unit unrouted nets $unrouted"
if {$unrouted > 0} {
  lappend fails "unrouted nets"
}

# The router writes one violation record per marker, each opened by a
# "violation type" line, and an empty file when it leaves none
set drc_file $reports/5_route_drc.rpt
if {![file exists $drc_file]} {
  record "pnr: $unit DRC report missing"
  lappend fails "DRC report"
} else {
  set fh [open $drc_file r]
  set drc 0
  while {[gets $fh line] >= 0} {
    if {[string match "violation type:*" [string trim $line]]} {
      incr drc
    }
  }
  close $fh
  record "pnr: $unit router DRC violations $drc"
  if {$drc > 0} {
    lappend fails "router DRC"
  }
}

# The last count the router logged must agree with its report
set route_log $::env(LOG_DIR)/5_2_route.log
set logged ""
if {[file exists $route_log]} {
  set fh [open $route_log r]
  foreach line [split [read $fh] "\n"] {
    regexp {Number of violations = (\d+)} $line -> logged
  }
  close $fh
}
if {$logged eq ""} {
  record "pnr: $unit router log without a violation count"
  lappend fails "router log"
} elseif {![info exists drc] || $logged != $drc} {
  record "pnr: $unit router logged $logged violations"
  lappend fails "router log"
}

# ============================================================================
# Timing at each corner
# ============================================================================

foreach corner {WC BC} {
  foreach {check kind} {max setup min hold} {
    # One path per group, clock and asynchronous checks apart
    set paths [find_timing_paths -path_delay $check -corner $corner -group_path_count 1 \
      -sort_by_slack]
    if {[llength $paths] == 0} {
      record "pnr: $unit $corner $kind no constrained path"
      lappend fails "$corner $kind"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    foreach path $paths {
      set slack [expr {min($slack, [get_property $path slack])}]
    }
    record [format "pnr: %s %s %s worst slack %.1f ps" $unit $corner $kind $slack]
    if {$slack < 0} {
      lappend fails "$corner $kind"
    }
  }
}

# ============================================================================
# Verdict
# ============================================================================

if {[llength $fails] == 0} {
  record "pnr: $unit clean"
} else {
  record "pnr: $unit FAIL ([join $fails {, }])"
}
close $out
