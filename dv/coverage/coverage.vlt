`verilator_config

// Count lines and branches of the RTL only. The cover points of the bound
// checkers are still counted, because coverage_off leaves cover statements on.
coverage_off -file "*dv/*"
