`verilator_config

// Package constants also serve the testbench, the model and the register header
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
