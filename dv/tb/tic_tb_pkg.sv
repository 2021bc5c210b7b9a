package tic_tb_pkg;

  import tic_pkg::*;
  import tic_reg_pkg::*;
  import tic_qual_pkg::*;
  import tic_ref_pkg::*;

  // ERROR COUNT
  int unsigned tb_errors;
  int unsigned tb_error_print_limit = 30;
  int unsigned tb_watchdog_cycles = 100000;  // a long test may raise it

  function automatic void tb_fail(string message);
    tb_errors++;
    if (tb_errors <= tb_error_print_limit) $display("%%Error: [%0t] %s", $time, message);
    else if (tb_errors == tb_error_print_limit + 1) $display("%%Error: further errors not printed");
  endfunction

  function automatic void tb_check(bit condition, string message);
    if (!condition) tb_fail(message);
  endfunction

  `include "tic_apb_agent.svh"
  `include "tic_adc_driver.svh"
  `include "tic_scoreboard.svh"
  `include "tic_coverage.svh"
  `include "tic_stream_monitor.svh"
  `include "tic_env.svh"

endpackage
