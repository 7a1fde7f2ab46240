`verilator_config
// Package constants serve many units, and a build of one unit uses few of them
lint_off -rule UNUSEDPARAM -file "*hv_pkg.sv"
// Assertions read the asynchronous reset in their disable iff clause
lint_off -rule SYNCASYNCNET
// The reconstruction package serves three builds, each using part of it
lint_off -rule UNUSEDPARAM -file "*hv_rstage_pkg.sv"
// Outputs a parent does not need are left open by name
lint_off -rule PINCONNECTEMPTY
