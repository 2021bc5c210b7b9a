// A core reset inside a register-file reset. The core leaves its reset while it still ignores
// the register file, so it runs on the register reset values (calibration on, automatic
// stages, depth 2^14, every qualification check off) until the register file's reset ends.
task automatic reset_in_apb_reset(tic_env env);
  localparam int DEPTH = 14;  // BATCH reset value
  localparam int PERIOD = GUARD_CLOCKS + (1 << DEPTH);
  localparam int APB_LOW = PERIOD + 3000;
  tic_cal_steps cal = new(env);
  int unsigned  apb_release;
  int unsigned  aborts;

  tb_watchdog_cycles = 5 * PERIOD;
  // The tone is quiet enough (mean x^2 near 5.4e6 LSB^2) that any power floor of QUAL_FLOOR's
  // upper range would abort its batches, so a core that left QUAL_* at 0 is seen.
  cal.setup(DEPTH, 0.1, 0.0005, 0.0, 0.0002);
  env.release_core("core release with calibration");
  env.vif.wait_cycles(1500);

  // CORE RESET INSIDE THE REGISTER-FILE RESET
  apb_release = env.vif.cycle + APB_LOW;
  fork
    env.apb_reset_pulse(APB_LOW);
  join_none
  env.vif.wait_cycles(200);
  env.core_reset_pulse(8, "core release in the register-file reset");

  // A whole batch runs before the register file returns. With QUAL_* at 0 no batch may abort.
  aborts = 0;
  while (env.vif.cycle < apb_release + 4) begin
    env.vif.wait_cycles(1);
    if (env.vif.framer_abort === 1'b1) aborts++;
  end
  tb_check(aborts == 0, $sformatf(
           "%0d abort clocks while the register file was in reset, with every check off", aborts));

  // BACK ON THE REGISTER FILE
  cal.wait_updates(1);
  env.wait_quiet(300);
  env.check_live("after the register-file reset");
  env.cal_checkpoint("after the register-file reset");
endtask
