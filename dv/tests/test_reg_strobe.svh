// STROBES, GAPS AND BACK-TO-BACK TRANSFERS
// Writes honour PSTRB byte by byte, so a COMMIT write whose byte 0 is not strobed requests
// nothing. Every address of the gaps in the register map, and every write to a read-only
// register, strobed or not, gets PSLVERR without wait states. Transfers run back to back, and
// the wait states of each are checked. Ones written to the bits without a field read back as 0.
// With rst_ni falling in clock f, reads of core resources set up from f + 2 are refused, and
// core events of f + 1 count while those of f + 2 do not.
localparam logic [31:0] STROBE_CAP_CTRL_MASK = 32'h0000_000F;
localparam logic [31:0] STROBE_CAP_ADDR_MASK = 32'h0000_1FFF;
// input clocks before f with full-scale codes, whose clips and saturated samples fall in f + 1
// and f + 2
localparam int unsigned STROBE_FULL_SCALE_BEFORE[4] = '{2, 1, LATENCY - 1, LATENCY - 2};

// A conditional of two string literals is a packed vector in Verilator, which pads the shorter one
// with spaces, so messages pick their words through string arguments.
function automatic string pick_text(bit condition, string yes, string no);
  return condition ? yes : no;
endfunction

class tic_strobe_steps;

  tic_env env;
  logic [31:0] cap_reg[int];  // CAP_CTRL and CAP_ADDR as the host wrote them

  function new(tic_env env);
    this.env = env;
    cap_reg[ADDR_CAP_CTRL] = '0;
    cap_reg[ADDR_CAP_ADDR] = '0;
  endfunction

  static function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    return (old & ~bytes) | (data & bytes);
  endfunction

  // A transfer started now, with its wait states checked. Returns the read data.
  task automatic access (bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                         bit expect_err, int expect_waits, string what, output logic [31:0] rdata);
    int unsigned start = env.vif.cycle;
    bit err;
    int waits;
    env.apb.transfer(write, addr, wdata, strb, rdata, err);
    waits = int'(env.apb.last_end_cycle - start) - 2;
    tb_check(err == expect_err, $sformatf(
             "reg_strobe: %s, %s 0x%03h strb %b, pslverr %0d, expected %0d",
             what,
             pick_text(
                 write, "write", "read"
             ),
             addr,
             strb,
             err,
             expect_err
             ));
    tb_check(waits == expect_waits, $sformatf(
             "reg_strobe: %s, %s 0x%03h took %0d wait states, expected %0d",
             what,
             pick_text(
                 write, "write", "read"
             ),
             addr,
             waits,
             expect_waits
             ));
  endtask

  task automatic cap_write(int addr, logic [31:0] data, logic [3:0] strb, logic [31:0] mask);
    logic [31:0] rdata;
    access (1'b1, 12'(addr), data, strb, 1'b0, 0, "register file write", rdata);
    cap_reg[addr] = merge(cap_reg[addr], data, strb) & mask;
    access (1'b0, 12'(addr), '0, '0, 1'b0, 0, "read back", rdata);
    tb_check((rdata & mask) == cap_reg[addr], $sformatf(
             "reg_strobe: 0x%03h reads 0x%08h after a write of 0x%08h with strb %b, expected 0x%08h",
             addr,
             rdata & mask,
             data,
             strb,
             cap_reg[addr]
             ));
  endtask

  task automatic snapshot(output logic [31:0] counts[NUM_COUNTERS], output logic [31:0] status,
                          output logic [31:0] cap_status);
    for (int i = 0; i < NUM_COUNTERS; i++) env.read_counter(counter_e'(i), counts[i]);
    env.apb.read(ADDR_STATUS, status);
    env.apb.read(ADDR_CAP_STATUS, cap_status);
  endtask

endclass

task automatic test_reg_strobe(tic_env env);
  tic_strobe_steps steps = new(env);
  tic_capture_steps cap = new(env, "reg_strobe");
  cap_expect_t expected;
  logic [3:0] no_byte0[] = '{4'b0000, 4'b0010, 4'b0100, 4'b1000, 4'b1110};
  int gaps[] = '{
      12'h038,
      12'h064,
      12'h068,
      12'h078,
      12'h090,
      12'h0B8,
      12'h1C0,
      12'h1C4,
      12'h1FC,
      12'h2C4,
      12'h30C,
      12'h30F,
      12'h314,
      12'h318,
      12'h32C,
      12'h380,
      12'h7FC,
      12'hF00
  };
  int read_only[] = '{
      ADDR_ID,
      ADDR_STATUS,
      ADDR_LIVE_GAIN + 28,
      ADDR_LIVE_SKEW + 4,
      ADDR_CAP_STATUS,
      ADDR_CAP_DATA
  };
  logic [31:0] counts[NUM_COUNTERS];
  logic [31:0] counts_after[NUM_COUNTERS];
  logic [31:0] status;
  logic [31:0] cap_status;
  logic [31:0] value;
  logic [31:0] rdata;
  int unsigned write_cycle;
  int unsigned trigger;

  tb_watchdog_cycles = 60000;
  env.drv.kind = tic_adc_driver::SRC_RANDOM;
  env.apb.wait_limit = CAP_READ_WAIT_MAX;
  env.sb.log_sample_counts = 1'b1;
  host_setup(env);
  env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
  env.write_reg(ADDR_IRQ_ENABLE, 32'h3FF);

  // COMMIT WITHOUT BYTE 0
  // APPLY, ROLLBACK and CAPTURE all sit in byte 0, so none of these writes may act.
  steps.cap_write(ADDR_CAP_CTRL, 32'h1, 4'b0001, STROBE_CAP_CTRL_MASK);
  steps.snapshot(counts, status, cap_status);
  foreach (no_byte0[i]) begin
    steps.access(1'b1, ADDR_COMMIT, 32'h0000_0007, no_byte0[i], 1'b0, 0, "COMMIT without byte 0",
                 rdata);
    steps.access(1'b0, ADDR_STATUS, '0, '0, 1'b0, 0, "STATUS after COMMIT", value);
    tb_check(!value[3], $sformatf(
             "reg_strobe: COMMIT_PENDING set by a COMMIT write with strb %b", no_byte0[i]));
    steps.access(1'b0, ADDR_CAP_STATUS, '0, '0, 1'b0, 0, "CAP_STATUS after COMMIT", value);
    tb_check(value[2:0] == cap_status[2:0], $sformatf(
             "reg_strobe: CAP_STATUS 0x%03h after a COMMIT write with strb %b, 0x%03h before",
             value[12:0],
             no_byte0[i],
             cap_status[12:0]
             ));
  end
  env.vif.wait_cycles(COMMIT_IDLE_CLOCKS + LATENCY + 100);
  for (int i = 0; i < NUM_COUNTERS; i++) env.read_counter(counter_e'(i), counts_after[i]);
  foreach (counts[i])
    if (i != CNT_CLIP && i != CNT_SAT)
      tb_check(counts_after[i] == counts[i], $sformatf(
               "reg_strobe: counter %0d moved from %0d to %0d after COMMIT writes without byte 0",
               i,
               counts[i],
               counts_after[i]
               ));
  env.apb.read_check(ADDR_STATUS, status, 32'h0000_FF1F, "STATUS after unstrobed commits");
  env.apb.read_check(ADDR_IRQ_STATUS, 32'h0, 32'h3FF, "IRQ_STATUS after unstrobed commits");
  env.apb.read_check(ADDR_CAP_STATUS, cap_status, 32'h1FFF, "CAP_STATUS after unstrobed commits");

  // COMMIT WITH BYTE 0 ALONE
  randomize_ovr(env, 16);
  env.wait_quiet(16);
  env.apb.write(ADDR_COMMIT, 32'h0000_0001, 4'b0001);
  write_cycle = env.apb.last_end_cycle;
  env.commit_expect("APPLY with byte 0 alone", write_cycle);
  env.apb.read(ADDR_STATUS, value);
  tb_check(value[3], "reg_strobe: COMMIT_PENDING clear in the clock after an APPLY with byte 0");
  env.wait_commit_done("APPLY with byte 0 alone", COMMIT_IDLE_CLOCKS + 40,
                       (int'(status[15:8]) + 1) % 256);
  env.wait_swaps_seen(1000);
  env.read_counter(CNT_SWAP, value);
  tb_check(
      value == counts[CNT_SWAP] + 1, $sformatf(
      "reg_strobe: CNT_SWAP %0d after one strobed APPLY, expected %0d", value, counts[CNT_SWAP] + 1
      ));

  // W1C OF BYTE 1 NEEDS ITS STROBE
  env.apb.read_check(ADDR_IRQ_STATUS, 32'h200, 32'h3FF, "IRQ_STATUS after the APPLY");
  steps.access(1'b1, ADDR_IRQ_STATUS, 32'h0000_03FF, 4'b0001, 1'b0, 0, "W1C byte 0", rdata);
  steps.access(1'b1, ADDR_IRQ_STATUS, 32'h0000_03FF, 4'b1100, 1'b0, 0, "W1C bytes 2 and 3", rdata);
  steps.access(1'b0, ADDR_IRQ_STATUS, '0, '0, 1'b0, 0, "IRQ_STATUS", value);
  tb_check(
      value[9:0] == 10'h200, $sformatf(
      "reg_strobe: IRQ_STATUS 0x%03h after W1C writes without byte 1, expected 0x200", value[9:0]));
  steps.access(1'b1, ADDR_IRQ_STATUS, 32'hFFFF_FFFF, 4'b0010, 1'b0, 0, "W1C byte 1", rdata);
  steps.access(1'b0, ADDR_IRQ_STATUS, '0, '0, 1'b0, 0, "IRQ_STATUS", value);
  tb_check(value[9:0] == 10'h0, $sformatf(
           "reg_strobe: IRQ_STATUS 0x%03h after a W1C of byte 1", value[9:0]));

  // CAPTURE WITH BYTE 0 ALONE, THEN ITS W1C
  steps.access(1'b1, ADDR_COMMIT, 32'hFFFF_FF04, 4'b0001, 1'b0, 0, "CAPTURE with byte 0", rdata);
  trigger = env.apb.last_end_cycle;
  steps.access(1'b0, ADDR_CAP_STATUS, '0, '0, 1'b0, 0, "CAP_STATUS after CAPTURE", value);
  tb_check(value[0] && value[5:3] == 3'b001, $sformatf(
           "reg_strobe: CAP_STATUS 0x%03h in the clock after a strobed CAPTURE", value[12:0]));
  cap.finish_capture(trigger, MODE_16WAY, expected, "capture from byte 0");
  env.vif.wait_cycles(4);
  steps.access(1'b1, ADDR_IRQ_STATUS, 32'h0000_0080, 4'b1110, 1'b0, 0, "W1C without byte 0", rdata);
  steps.access(1'b0, ADDR_IRQ_STATUS, '0, '0, 1'b0, 0, "IRQ_STATUS", value);
  tb_check(value[9:0] == 10'h080, $sformatf(
           "reg_strobe: IRQ_STATUS 0x%03h after a capture and a W1C without byte 0, expected 0x080",
           value[9:0]
           ));
  steps.access(1'b1, ADDR_IRQ_STATUS, 32'h0000_0080, 4'b0001, 1'b0, 0, "W1C of byte 0", rdata);
  steps.access(1'b0, ADDR_IRQ_STATUS, '0, '0, 1'b0, 0, "IRQ_STATUS", value);
  tb_check(value[9:0] == 10'h0, $sformatf(
           "reg_strobe: IRQ_STATUS 0x%03h after a W1C of CAPTURE_DONE", value[9:0]));

  // BACK-TO-BACK READS OF CAP_DATA BETWEEN ZERO-WAIT TRANSFERS
  for (int k = 0; k < 12; k++) begin
    cap_sel_t sel;
    cap_word_t word;
    logic [31:0] gain = 32'($signed(env.random_param(env.requested().bounds).gain));
    int addr = ADDR_OVR_GAIN + 4 * $urandom_range(0, 15);
    sel.ram = (k % 2 == 0) ? CAP_RAM_RAW : CAP_RAM_CORR;
    sel.word = CAP_ADDR_W'($urandom_range(0, CAP_WORDS - 1));
    sel.slice = CAP_SLICE_IDX_W'($urandom_range(0, CAP_SLICES - 1));
    word = (sel.ram == CAP_RAM_RAW) ? expected.raw[sel.word] : expected.corrected[sel.word];
    steps.cap_write(ADDR_CAP_ADDR, 32'(sel), 4'b0011, STROBE_CAP_ADDR_MASK);
    steps.access(1'b0, ADDR_CAP_DATA, '0, '0, 1'b0, CAP_FAST_WAITS, "CAP_DATA", value);
    tb_check(value == word[sel.slice*CAP_SLICE_W+:CAP_SLICE_W], $sformatf(
             "reg_strobe: CAP_DATA RAM %0d word %0d slice %0d is 0x%08h, expected 0x%08h",
             sel.ram,
             sel.word,
             sel.slice,
             value,
             word[sel.slice*CAP_SLICE_W+:CAP_SLICE_W]
             ));
    steps.access(1'b1, 12'(addr), gain, 4'hF, 1'b0, 0, "OVR_GAIN write", rdata);
    env.image[addr] = env.sign_extend(gain, 18);
    steps.access(1'b0, ADDR_CAP_DATA, '0, '0, 1'b0, CAP_FAST_WAITS, "CAP_DATA again", rdata);
    tb_check(rdata == value, $sformatf(
             "reg_strobe: CAP_DATA read twice gave 0x%08h and 0x%08h", value, rdata));
    steps.access(1'b0, 12'(addr), '0, '0, 1'b0, 0, "OVR_GAIN read", value);
    tb_check(value == env.image[addr], $sformatf(
             "reg_strobe: OVR_GAIN read back 0x%08h after a CAP_DATA read, expected 0x%08h",
             value,
             env.image[addr]
             ));
  end

  // PARTIAL STROBES ON IRQ_ENABLE, CAP_CTRL AND CAP_ADDR
  env.write_reg(ADDR_IRQ_ENABLE, 32'h0);
  random_rw(env, ADDR_IRQ_ENABLE, 10);
  for (int k = 0; k < 10; k++) begin
    // HOST alone, so no trigger of the running core can start a capture
    steps.cap_write(ADDR_CAP_CTRL, $urandom() & 32'hFFFF_FFF9, 4'($urandom_range(0, 15)),
                    STROBE_CAP_CTRL_MASK);
    steps.cap_write(ADDR_CAP_ADDR, $urandom(), 4'($urandom_range(0, 15)), STROBE_CAP_ADDR_MASK);
  end
  steps.cap_write(ADDR_CAP_CTRL, 32'h0, 4'hF, STROBE_CAP_CTRL_MASK);

  // GAPS OF THE MAP
  foreach (gaps[i]) begin
    steps.access(1'b0, 12'(gaps[i]), '0, '0, 1'b1, 0, "read of a gap", value);
    steps.access(1'b1, 12'(gaps[i]), 32'hFFFF_FFFF, 4'hF, 1'b1, 0, "write to a gap", rdata);
    steps.access(1'b1, 12'(gaps[i]), 32'hFFFF_FFFF, 4'h0, 1'b1, 0, "unstrobed write to a gap",
                 rdata);
  end

  // READ-ONLY REGISTERS, WITH AND WITHOUT STROBES
  env.apb.read(ADDR_CAP_STATUS, cap_status);
  env.apb.read(ADDR_STATUS, status);
  foreach (read_only[i]) begin
    steps.access(1'b1, 12'(read_only[i]), 32'hFFFF_FFFF, 4'hF, 1'b1, 0, "write to a read-only",
                 rdata);
    steps.access(1'b1, 12'(read_only[i]), 32'hFFFF_FFFF, 4'h0, 1'b1, 0,
                 "unstrobed write to a read-only", rdata);
  end
  env.apb.read_check(ADDR_CAP_STATUS, cap_status, 32'h1FFF, "CAP_STATUS after refused writes");
  env.apb.read_check(ADDR_STATUS, status, 32'h0001_FF1F, "STATUS after refused writes");
  env.apb.read_check(ADDR_ID, ID_VALUE, '1, "ID after refused writes");
  foreach (env.image[addr]) check_rw_image(env, addr, "after the refused writes");
  env.apb.read_check(ADDR_CAP_CTRL, steps.cap_reg[ADDR_CAP_CTRL], STROBE_CAP_CTRL_MASK,
                     "CAP_CTRL after refused writes");
  env.apb.read_check(ADDR_CAP_ADDR, steps.cap_reg[ADDR_CAP_ADDR], STROBE_CAP_ADDR_MASK,
                     "CAP_ADDR after refused writes");

  // ROLLBACK WITH BYTE 0 AND BYTE 3
  env.read_counter(CNT_ROLLBACK, counts[CNT_ROLLBACK]);
  env.read_counter(CNT_SWAP, counts[CNT_SWAP]);
  env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
  env.wait_quiet(16);
  env.apb.write(ADDR_COMMIT, 32'h0000_0002, 4'b1001);
  write_cycle = env.apb.last_end_cycle;
  env.sb.host_commit(env.requested(), env.ovr_values(), write_cycle, "ROLLBACK with byte 0", 1'b0,
                     1'b1);
  env.wait_swaps_seen(COMMIT_IDLE_CLOCKS + LATENCY + 100);
  env.vif.wait_cycles(20);
  env.apb.read_check(ADDR_IRQ_STATUS, 32'h010, 32'h3FF, "IRQ_STATUS after a strobed ROLLBACK");
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_ROLLBACK), counts[CNT_ROLLBACK] + 1, '1,
                     "CNT_ROLLBACK after a strobed ROLLBACK");
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_SWAP), counts[CNT_SWAP] + 1, '1,
                     "CNT_SWAP after a strobed ROLLBACK");
  env.vif.wait_cycles(200);

  // BITS WITHOUT A FIELD
  // Ones written to them are ignored without PSLVERR and read as 0, while the fields keep their
  // values. The QUAL_* registers keep all 32 bits, and COMMIT with ones above bit 2 alone requests
  // nothing.
  begin
    logic [31:0] spare[int];
    logic [31:0] earlier;
    spare[ADDR_CTRL] = 32'hFFFF_FFF8;
    spare[ADDR_STAGE] = 32'hFFFF_FFC0;
    spare[ADDR_BATCH] = 32'hFFFF_F0E0;
    spare[ADDR_MU] = 32'hF000_F000;
    spare[ADDR_CONV] = 32'hFFFF_0000;
    spare[ADDR_IRQ_ENABLE] = 32'hFFFF_FC00;
    foreach (spare[addr]) begin
      string what = $sformatf("0x%03h with ones in 0x%08h", addr, spare[addr]);
      steps.access(1'b1, 12'(addr), env.image[addr] | spare[addr], 4'hF, 1'b0, 0, what, rdata);
      steps.access(1'b0, 12'(addr), '0, '0, 1'b0, 0, what, value);
      tb_check(value == env.image[addr], $sformatf(
               "reg_strobe: %s reads 0x%08h, expected 0x%08h", what, value, env.image[addr]));
    end
    spare.delete();
    spare[ADDR_QUAL_CLIP] = 32'hFFFF_0000;
    spare[ADDR_QUAL_TONE] = 32'hFFFF_F0F0;
    spare[ADDR_QUAL_FLOOR] = 32'hFF00_0000;
    foreach (spare[addr]) begin
      string what = $sformatf("0x%03h with ones in 0x%08h", addr, spare[addr]);
      steps.access(1'b1, 12'(addr), env.image[addr] | spare[addr], 4'hF, 1'b0, 0, what, rdata);
      steps.access(1'b0, 12'(addr), '0, '0, 1'b0, 0, what, value);
      tb_check(value == (env.image[addr] | spare[addr]), $sformatf(
               "reg_strobe: %s reads 0x%08h, expected all written bits 0x%08h",
               what,
               value,
               env.image[addr] | spare[addr]
               ));
      steps.access(1'b1, 12'(addr), env.image[addr], 4'hF, 1'b0, 0, what, rdata);
    end
    foreach (steps.cap_reg[addr]) begin
      logic [31:0] mask = (addr == ADDR_CAP_CTRL) ? STROBE_CAP_CTRL_MASK : STROBE_CAP_ADDR_MASK;
      string what = $sformatf("0x%03h with ones in 0x%08h", addr, ~mask);
      steps.access(1'b1, 12'(addr), steps.cap_reg[addr] | ~mask, 4'hF, 1'b0, 0, what, rdata);
      steps.access(1'b0, 12'(addr), '0, '0, 1'b0, 0, what, value);
      tb_check(value == steps.cap_reg[addr], $sformatf(
               "reg_strobe: %s reads 0x%08h, expected 0x%08h", what, value, steps.cap_reg[addr]));
    end
    steps.access(1'b0, ADDR_IRQ_STATUS, '0, '0, 1'b0, 0, "IRQ_STATUS", earlier);
    steps.access(1'b1, ADDR_IRQ_STATUS, 32'hFFFF_FC00, 4'hF, 1'b0, 0, "W1C of bits 31:10", rdata);
    steps.access(1'b0, ADDR_IRQ_STATUS, '0, '0, 1'b0, 0, "IRQ_STATUS", value);
    tb_check(value[31:10] == '0 && (value & earlier) == earlier, $sformatf(
             "reg_strobe: IRQ_STATUS 0x%08h after a W1C of bits 31:10, 0x%08h before", value, earlier));
    steps.access(1'b1, ADDR_COMMIT, 32'hFFFF_FFF8, 4'hF, 1'b0, 0, "COMMIT bits 31:3", rdata);
    steps.access(1'b0, ADDR_COMMIT, '0, '0, 1'b0, 0, "COMMIT read", value);
    tb_check(value == '0, $sformatf("reg_strobe: COMMIT reads 0x%08h", value));
    steps.access(1'b0, ADDR_STATUS, '0, '0, 1'b0, 0, "STATUS", value);
    tb_check(value[31:17] == '0 && value[7:5] == '0 && !value[3], $sformatf(
             "reg_strobe: STATUS 0x%08h after COMMIT bits 31:3, bits 31:17 and 7:5 must read 0 and COMMIT_PENDING clear",
             value));
    steps.access(1'b0, ADDR_CAP_STATUS, '0, '0, 1'b0, 0, "CAP_STATUS", value);
    tb_check(value[31:13] == '0, $sformatf("reg_strobe: CAP_STATUS 0x%08h, bits 31:13 set", value));
  end
  env.vif.wait_cycles(COMMIT_IDLE_CLOCKS + LATENCY + 100);
  env.read_counter(CNT_SWAP, value);
  tb_check(value == counts[CNT_SWAP] + 1, $sformatf(
           "reg_strobe: CNT_SWAP %0d after writes of bits without a field, expected %0d",
           value,
           counts[CNT_SWAP] + 1
           ));

  // ENTRY INTO A CORE RESET
  // With rst_ni falling in clock f, a transfer set up in f + 1 or earlier is served with the
  // core's values. From f + 2 STATUS reads CORE_RESET alone, and LIVE_* and CAP_STATUS get PSLVERR
  // without wait states. Each probe has a core reset of its own.
  begin
    logic [11:0] probes[] = '{ADDR_STATUS, ADDR_LIVE_GAIN + 12, ADDR_CAP_STATUS};
    foreach (probes[i])
    for (int k = 1; k <= 6; k++) begin
      int unsigned fall;
      bit err;
      bit in_reset = (k >= 2);
      string what = $sformatf("read of 0x%03h set up in f + %0d", probes[i], k);
      env.vif.drive_point();
      env.vif.rst_n = 1'b0;
      fall = env.vif.cycle;
      env.sb.core_reset(fall);
      while (env.vif.cycle + 1 < fall + k) env.vif.wait_cycles(1);
      env.apb.try_read(probes[i], value, err);
      tb_check(env.apb.last_end_cycle == fall + k + 1, $sformatf(
               "reg_strobe: %s completed in f + %0d", what, env.apb.last_end_cycle - fall));
      if (probes[i] == ADDR_STATUS) begin
        tb_check(!err, {"reg_strobe: ", what, ", pslverr"});
        tb_check(value[16] == in_reset && (!in_reset || value == 32'h0001_0000), $sformatf(
                 "reg_strobe: %s, STATUS 0x%08h, expected CORE_RESET %0d%s",
                 what,
                 value,
                 in_reset,
                 pick_text(
                     in_reset, " alone", ""
                 )
                 ));
      end else begin
        tb_check(err == in_reset, $sformatf(
                 "reg_strobe: %s, pslverr %0d, expected %0d", what, err, in_reset));
      end
      env.vif.wait_cycles(8 - k);
      env.release_core({"core release after the ", what});
      env.wait_swaps_seen(1000);
      env.vif.wait_cycles(20);
    end
  end

  // EVENTS AROUND THE ENTRY
  // Core events of clock f + 1 count and those of f + 2 do not. Full-scale codes on every lane
  // give clips of clocks f + 1 and f + 2 and saturated samples on the output in those clocks.
  // CNT_CLIP is cleared in f - 6 and CNT_SAT in f - 4, and both are read while the core is in
  // reset. The clips come from the reference ingest on the recorded inputs, the saturated samples
  // from the model.
  begin
    int unsigned fall = env.vif.cycle + 80;
    int unsigned clip_clear;
    int unsigned sat_clear;
    logic [31:0] clips;
    logic [31:0] saturated;
    longint expected_clips = 0;
    longint least, most;
    foreach (STROBE_FULL_SCALE_BEFORE[i]) env.drv.force_clip_code(fall - STROBE_FULL_SCALE_BEFORE[i], 16'hFFFF);
    while (env.vif.cycle + 2 < fall - 6) env.vif.wait_cycles(1);
    env.apb.write(12'(ADDR_CNT_BASE + 4 * CNT_CLIP), 32'h0);
    clip_clear = env.apb.last_end_cycle;
    env.apb.write(12'(ADDR_CNT_BASE + 4 * CNT_SAT), 32'h0);
    sat_clear = env.apb.last_end_cycle;
    tb_check(clip_clear == fall - 6 && sat_clear == fall - 4, $sformatf(
             "reg_strobe: counter clears in clocks %0d and %0d, planned f - 6 and f - 4 with f = %0d",
             clip_clear,
             sat_clear,
             fall
             ));
    while (env.vif.cycle + 1 < fall) env.vif.wait_cycles(1);
    env.vif.drive_point();
    env.vif.rst_n = 1'b0;
    tb_check(env.vif.cycle == fall, $sformatf(
             "reg_strobe: rst_ni driven low in clock %0d, planned %0d", env.vif.cycle, fall));
    env.sb.core_reset(fall);
    env.vif.wait_cycles(4);
    env.read_counter(CNT_CLIP, clips);
    env.read_counter(CNT_SAT, saturated);
    env.vif.wait_cycles(4);
    env.release_core("core release after the counted entry");
    env.wait_swaps_seen(1000);
    env.vif.wait_cycles(20);
    for (int unsigned c = clip_clear - 3; c <= fall - 2; c++)
      expected_clips += $countones(tic_ref_pkg::ref_ingest_16(env.sb.inputs[c]).clip);
    tb_check(longint'(clips) == expected_clips, $sformatf(
             "reg_strobe: CNT_CLIP %0d in the core reset, the clips of clocks f - 6 to f + 1 are %0d",
             clips,
             expected_clips
             ));
    env.sb.event_bounds(tic_scoreboard::EV_SAT, sat_clear + 1, fall + 3, least, most);
    tb_check(least == most && longint'(saturated) == least, $sformatf(
             "reg_strobe: CNT_SAT %0d in the core reset, the model has %s in clocks f - 4 to f + 1",
             saturated,
             range_text(
                 least, most
             )
             ));
    env.sb.event_bounds(tic_scoreboard::EV_SAT, fall + 3, fall + 4, least, most);
    tb_check(least > 0, "reg_strobe: no saturated sample on the output in clock f + 2, stimulus is wrong");
  end
  env.vif.wait_cycles(200);
endtask
