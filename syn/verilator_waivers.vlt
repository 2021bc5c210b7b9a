`verilator_config

// Shared constants of the register map and formats, also read by the testbench and the models.
lint_off -rule UNUSEDPARAM -file "*rtl/tic_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/tic_reg_pkg.sv"

// The synchronized resets are asynchronous resets that the assertions also read on the clock.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/tic_rst_sync.sv"
