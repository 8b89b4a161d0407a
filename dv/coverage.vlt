`verilator_config

// Coverage counts the RTL only, so the bound checkers are left out
coverage_off -file "*dv/sva/*"
