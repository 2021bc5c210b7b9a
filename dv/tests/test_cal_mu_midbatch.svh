// the store after an update of a recorded batch with other step shifts
function automatic store_t cal_update_with_mu(cal_record_t record, logic [31:0] mu);
  batch_cfg_t cfg = record.cfg;
  tic_ref_cal_pkg::ref_update_t update;
  cfg.mu_gain = mu[3:0];
  cfg.mu_offset = mu[7:4];
  cfg.mu_skew = mu[11:8];
  update = tic_ref_cal_pkg::ref_cal_update(record.store_before, record.applied, cfg, record.stats,
                                           record.skew, 3'b000);
  return tic_ref_cal_pkg::ref_cal_apply(record.store_before, update, record.applied);
endfunction

task automatic test_cal_mu_midbatch(tic_env env);
  localparam int DEPTH = 12;
  localparam logic [31:0] MU_NEW = 32'h0000_0232;
  tic_cal_steps cal = new(env);
  logic [31:0] mu_old;
  cal_record_t record;

  cal.setup(DEPTH, 0.6, 0.02, 0.004, 0.06);
  env.release_core("core release with calibration");
  cal.wait_updates(2);
  cal.check_store("before the MU write");
  mu_old = env.image[ADDR_MU];

  // MU WRITTEN IN THE MIDDLE OF A BATCH
  cal.wait_offset(GUARD_CLOCKS + 2000);
  env.write_reg(ADDR_MU, MU_NEW);
  cal.wait_updates(1);
  record = cal.last();
  tb_check(record.cfg.mu_gain == mu_old[3:0] && record.cfg.mu_skew == mu_old[11:8], $sformatf(
           "model took MU %0h %0h %0h for the batch in progress",
           record.cfg.mu_skew,
           record.cfg.mu_offset,
           record.cfg.mu_gain
           ));
  tb_check(cal_update_with_mu(record, MU_NEW) != record.store_after,
           "the new MU gives the same store, stimulus cannot tell them apart");
  cal.check_store("update of the batch that saw the MU write");

  // NEXT BATCH USES THE NEW VALUE
  cal.wait_updates(1);
  record = cal.last();
  tb_check(
      record.cfg.mu_gain == MU_NEW[3:0] && record.cfg.mu_offset == MU_NEW[7:4] &&
               record.cfg.mu_skew == MU_NEW[11:8],
      "model did not latch the new MU");
  tb_check(cal_update_with_mu(record, mu_old) != record.store_after,
           "the old MU gives the same store, stimulus cannot tell them apart");
  cal.check_store("first update with the new MU");
  cal.wait_updates(1);
  cal.check_store("second update with the new MU");
  cal.check_final("mu midbatch end");
endtask
