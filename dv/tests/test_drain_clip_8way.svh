// CNT_CLIP ACROSS AN 8-TO-16 DRAIN
// Calibration from reset in 8-way mode, then a commit to 16-way mode at a guard start. Full-scale
// codes are forced on clocks around the commit point C. The pair before C is the last 8-way beat
// and counts its even channels. The pair that starts at C is a bubble, as is every clock of the
// drain, so none of its codes count, although the first clock of the pair is in C itself. Odd
// channels count only once the input resumes in 16-way mode.
typedef struct {
  int offset;  // input clock, from C
  logic [15:0] lanes;  // channels forced to code 4095
  int counted;  // clipped samples that CNT_CLIP must count
} drain_clip_t;

task automatic test_drain_clip_8way(tic_env env);
  tic_drain_steps steps = new(env, "drain_clip_8way");
  drain_clip_t clips[$];
  int unsigned point;
  int unsigned clear_cycle;
  int expected = 0;
  logic [31:0] count;

  tb_watchdog_cycles = 100000;
  clips.push_back('{-4, 16'hAAAA, 0});  // odd channels of the guard's first pair
  clips.push_back('{-3, 16'hAAAA, 0});
  clips.push_back('{-2, 16'h0001, 1});  // last 8-way pair
  clips.push_back('{-1, 16'h0005, 2});
  clips.push_back('{0, 16'h0055, 0});  // pair dropped by the drain
  clips.push_back('{1, 16'h5555, 0});
  clips.push_back('{64, 16'hFFFF, 0});  // drain
  clips.push_back('{120, 16'hFFFF, 0});
  clips.push_back('{140, 16'h000E, 3});  // 16-way after the drain

  steps.start(MODE_8WAY);
  steps.cal.wait_updates(1);
  steps.settle();
  env.apb.write(12'(ADDR_CNT_BASE + 4 * CNT_CLIP), 32'h0);
  clear_cycle = env.apb.last_end_cycle;
  steps.commit_mode(MODE_16WAY, "commit to 16-way", point);
  tb_check(point >= clear_cycle + 100, "drain_clip_8way: counter cleared too close to the drain");
  foreach (clips[i]) begin
    env.drv.force_clip_code(point + clips[i].offset, clips[i].lanes);
    expected += clips[i].counted;
  end
  steps.check_point(point, "commit to 16-way");
  env.vif.wait_cycles(point + 400 - env.vif.cycle);
  env.read_counter(CNT_CLIP, count);
  $display("drain_clip_8way: commit point %0d, CNT_CLIP %0d, expected %0d", point, count,
           expected);
  tb_check(count == expected, $sformatf(
           "drain_clip_8way: CNT_CLIP %0d after the 8-to-16 drain, expected %0d", count, expected));
  env.wait_swaps_seen(4000);
  steps.cal.wait_updates(1);
  steps.settle();
  steps.cal.check_final("drain clip end");
endtask
