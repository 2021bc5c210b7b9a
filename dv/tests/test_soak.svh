task automatic test_soak(tic_env env);
  use_tone(env, 0.7, 333);
  host_setup(env);
  for (int k = 0; k < 90; k++) begin
    int action = $urandom_range(0, 9);
    string what = $sformatf("soak %0d action %0d", k, action);
    case (action)
      0, 1, 2: random_commit(env, what, 20);
      3: begin
        bounds_t b;
        b.gain_min   = gain_t'($urandom_range(30000, 65536));
        b.gain_max   = gain_t'($urandom_range(65536, 120000));
        b.offset_min = offset_t'(-$urandom_range(0, 40000));
        b.offset_max = offset_t'($urandom_range(0, 40000));
        b.skew_min   = skew_t'(-$urandom_range(0, 50000));
        b.skew_max   = skew_t'($urandom_range(0, 50000));
        env.set_bounds(b);
        random_commit(env, what, 20);
      end
      4: begin
        stage_ctrl_e choice[3] = '{STAGE_OVERRIDE, STAGE_FREEZE, STAGE_BYPASS};
        env.set_stages(choice[$urandom_range(0, 2)], choice[$urandom_range(0, 2)],
                       choice[$urandom_range(0, 2)]);
        random_commit(env, what);
      end
      5: env.drv.drop_valid(env.vif.cycle + $urandom_range(5, 50), $urandom_range(1, 20));
      6: begin
        env.drv.pulse_interf(env.vif.cycle + $urandom_range(5, 50), $urandom_range(1, 5));
        env.drv.force_clip_code(env.vif.cycle + $urandom_range(5, 50), 16'($urandom()));
      end
      7: begin
        if ($urandom_range(0, 1)) randomize_ovr(env, 8);
        env.core_reset_pulse($urandom_range(4, 12), what);
        env.wait_swaps_seen(1000);
      end
      8: begin
        env.set_ctrl(1'b0, mode_e'(!env.applied.mode));
        random_commit(env, what, 0, 2000);
      end
      default: begin
        case ($urandom_range(
            0, 2
        ))
          0: use_tone(env, 0.95, $urandom_range(1, 2000));
          1: use_noise(env, 0.25);
          default: begin
            env.drv.kind = tic_adc_driver::SRC_RANDOM;
            env.drv.random_lo = 0;
            env.drv.random_hi = 4095;
          end
        endcase
      end
    endcase
    env.vif.wait_cycles($urandom_range(60, 400));
  end
  env.check_live("soak end");
  env.vif.wait_cycles(200);
endtask
