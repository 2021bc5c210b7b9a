`verilator_config

// LINE AND BRANCH COUNTERS IN RTL ONLY
// Covergroups and cover properties of dv/tb keep their counters.
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
