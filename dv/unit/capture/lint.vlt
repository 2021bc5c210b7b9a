`verilator_config
// Shared package constants serve other units, so unused ones are expected here.
lint_off -rule UNUSEDPARAM -file "*/tic_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/tic_capture_pkg.sv"
// The shared assertion macro disables on the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*/tic_capture.sv"
