package tic_selftest_pkg;

  import tic_pkg::*;
  import tic_reg_pkg::*;

  int errors = 0;
  int checks = 0;

  // CHECKS
  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("FAIL %s", what);
    end
  endfunction

  function automatic void check_eq(longint got, longint expected, string what);
    check(got == expected, $sformatf("%s: got %0d, expected %0d", what, got, expected));
  endfunction

  // The verdict line is read by the runner, and a failed run ends with a nonzero status.
  function automatic void report(string what);
    if (errors == 0) $display("PASS %0d checks", checks);
    else $display("FAIL %0d of %0d checks", errors, checks);
    if (errors != 0) $fatal(1, "%s self-test failed", what);
  endfunction

  // HELPERS
  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Reset values of the stage controls, bounds and slews
  function automatic applied_t reset_applied(mode_e mode, bit cal_en);
    applied_t applied;
    applied.cal_en = cal_en;
    applied.mode = mode;
    applied.stages = '{skew: STAGE_AUTO, offset: STAGE_AUTO, gain: STAGE_AUTO};
    applied.bounds = '{
        gain_min: GAIN_MIN_DEFAULT,
        gain_max: GAIN_MAX_DEFAULT,
        offset_min: OFFSET_MIN_DEFAULT,
        offset_max: OFFSET_MAX_DEFAULT,
        skew_min: SKEW_MIN_DEFAULT,
        skew_max: SKEW_MAX_DEFAULT
    };
    applied.slew = '{
        gain: SLEW_GAIN_DEFAULT,
        offset: SLEW_OFFSET_DEFAULT,
        skew: SLEW_SKEW_DEFAULT
    };
    applied.rollback_auto = 1'b0;
    return applied;
  endfunction

endpackage
