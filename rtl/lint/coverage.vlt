`verilator_config

// Coverage counts the design only, not the testbench and its models
coverage_off -file "*dv/*"
