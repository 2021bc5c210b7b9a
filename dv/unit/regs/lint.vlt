`verilator_config
// Shared package constants serve other units, so unused ones are expected here.
lint_off -rule UNUSEDPARAM -file "*/tic_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/tic_reg_pkg.sv"
// The register file and the core control are linted together without a top.
lint_off -rule MULTITOP
