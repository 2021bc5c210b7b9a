`verilator_config

// Shared constants of the register map and formats, also read by the testbench and the models.
lint_off -rule UNUSEDPARAM -file "*rtl/tic_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/tic_reg_pkg.sv"

// The last synchronizer stage is an asynchronous reset and is also read on the clock for iso_o.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/tic_rst_sync.sv"
