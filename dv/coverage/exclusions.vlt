`verilator_config
// Coverage exclusions, each with its reason. Only the RTL under rtl/ is counted.

// Testbench code, models and checkers are not design
coverage_off -file "*dv/*"
coverage_off -file "*syn/*"
