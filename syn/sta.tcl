# ============================================================================
# sta.tcl : OpenSTA setup timing of a synthesized netlist
# ============================================================================

set top      $::env(HV_TOP)
set out      $::env(HV_OUT)
set period   $::env(HV_PERIOD_PS)
set io_delay [expr {$period * 0.2}]

# Library units are picoseconds, so the cell libraries are read first
foreach lib [concat $::env(HV_CELL_LIBS) $::env(HV_RAM_LIBS)] {
  read_liberty $lib
}
# Netlists of separately synthesized units come before the top level
if {[info exists ::env(HV_NETLISTS)]} {
  foreach netlist $::env(HV_NETLISTS) {
    read_verilog $netlist
  }
}
read_verilog $out/$top.v
link_design $top

# ============================================================================
# Constraints
# ============================================================================

set clock_port [get_ports clk_i]
set data_in    [delete_from_list [all_inputs] $clock_port]

create_clock -name clk -period $period $clock_port
set_input_delay  $io_delay -clock clk $data_in
set_output_delay $io_delay -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_in
set_load 2.0 [all_outputs]

# The reset tree is not buffered before placement, so only data pins are
# timed: the reset input and the recovery and removal checks are left out
set_false_path -from [get_ports rst_ni]
set sta_recovery_removal_checks_enabled 0

# ============================================================================
# Reports
# ============================================================================

# Worst path to each of up to 5,000 endpoints, grouped by register later
report_checks -path_delay max -group_path_count 5000 -endpoint_path_count 1 \
  -format summary > $out/paths.txt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/paths_full.txt

report_wns -digits 1 > $out/wns.txt
report_tns -digits 1 > $out/tns.txt
set fh [open $out/violations.txt w]
puts $fh "failing_endpoints [sta::endpoint_violation_count max]"
close $fh
