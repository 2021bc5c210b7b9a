`verilator_config
// Shared package constants serve other units, so unused ones are expected here.
lint_off -rule UNUSEDPARAM -file "*/tic_pkg.sv"
