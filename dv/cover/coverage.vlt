`verilator_config
// Testbench code is left out of the line and branch data. The cover
// properties of dv/cover are user points, which this does not turn off.
coverage_off -file "dv/*"
