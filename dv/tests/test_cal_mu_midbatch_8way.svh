// MU written in the middle of an 8-way batch. The batch in progress must keep the old step
// shifts and the next batch must take the new ones, each update against the model.
task automatic test_cal_mu_midbatch_8way(tic_env env);
  localparam int DEPTH = 12;
  localparam logic [31:0] MU_NEW = 32'h0000_0232;
  tic_cal_steps cal = new(env);
  logic [31:0] mu_old;
  cal_record_t record;

  cal.setup(DEPTH, 0.6, 0.02, 0.004, 0.06);
  env.drv.scramble_odd = 1'b1;
  env.set_ctrl(1'b1, MODE_8WAY);
  env.release_core("core release with 8-way calibration");
  cal.wait_updates(2);
  tb_check(cal.last().skew.mode == MODE_8WAY, "model batch not in 8-way mode");
  cal.check_store("8-way, before the MU write");
  mu_old = env.image[ADDR_MU];

  // MU WRITTEN IN THE MIDDLE OF A BATCH
  cal.wait_offset(GUARD_CLOCKS + 1000);
  env.write_reg(ADDR_MU, MU_NEW);
  cal.wait_updates(1);
  record = cal.last();
  tb_check(record.cfg.mu_gain == mu_old[3:0] && record.cfg.mu_offset == mu_old[7:4] &&
               record.cfg.mu_skew == mu_old[11:8], $sformatf(
           "model took MU %0h %0h %0h for the 8-way batch in progress",
           record.cfg.mu_skew,
           record.cfg.mu_offset,
           record.cfg.mu_gain
           ));
  tb_check(cal_update_with_mu(record, MU_NEW) != record.store_after,
           "the new MU gives the same store, stimulus cannot tell them apart");
  cal.check_store("8-way update of the batch that saw the MU write");

  // NEXT BATCH USES THE NEW VALUE
  cal.wait_updates(1);
  record = cal.last();
  tb_check(
      record.cfg.mu_gain == MU_NEW[3:0] && record.cfg.mu_offset == MU_NEW[7:4] &&
               record.cfg.mu_skew == MU_NEW[11:8],
      "model did not latch the new MU in 8-way mode");
  tb_check(cal_update_with_mu(record, mu_old) != record.store_after,
           "the old MU gives the same store, stimulus cannot tell them apart");
  cal.check_store("8-way, first update with the new MU");
  cal.wait_updates(1);
  cal.check_store("8-way, second update with the new MU");
  cal.check_final("8-way mu midbatch end");
endtask
