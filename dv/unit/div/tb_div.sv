// Unit testbench of tic_div against an exact model of the rounded, saturated quotient.
module tb_div;

  import tic_pkg::*;

  localparam int LATENCY = 28;
  localparam int NUM_CLOCKS = 200000;
  localparam int OPERAND_W = 49;
  localparam int KIND_W = 2;
  localparam int QUOT_W = 18;
  localparam int QUOT_FRAC = 17;
  localparam int WIDE_W = 128;

  typedef logic signed [OPERAND_W-1:0] num_t;
  typedef logic [OPERAND_W-1:0] den_t;
  typedef logic signed [QUOT_W-1:0] quot_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef struct {
    longint issued;
    num_t num;
    den_t den;
    logic [LANE_IDX_W-1:0] chan;
    logic [KIND_W-1:0] kind;
    quot_t quot;
    logic ovf;
  } request_t;

  localparam num_t NUM_MAX = num_t'({1'b0, {(OPERAND_W - 1) {1'b1}}});
  localparam num_t NUM_MIN = num_t'({1'b1, {(OPERAND_W - 1) {1'b0}}});
  localparam den_t DEN_MAX = '1;
  localparam quot_t QUOT_MAX = quot_t'({1'b0, {(QUOT_W - 1) {1'b1}}});
  localparam quot_t QUOT_MIN = quot_t'({1'b1, {(QUOT_W - 1) {1'b0}}});

  logic clk;
  logic rst_n = 1'b0;
  logic req_valid = 1'b0;
  num_t req_num = '0;
  den_t req_den = '0;
  logic [LANE_IDX_W-1:0] req_chan = '0;
  logic [KIND_W-1:0] req_kind = '0;
  logic res_valid;
  quot_t res_quot;
  logic res_ovf;
  logic [LANE_IDX_W-1:0] res_chan;
  logic [KIND_W-1:0] res_kind;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tic_div dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(req_valid),
      .req_num_i  (req_num),
      .req_den_i  (req_den),
      .req_chan_i (req_chan),
      .req_kind_i (req_kind),
      .res_valid_o(res_valid),
      .res_quot_o (res_quot),
      .res_ovf_o  (res_ovf),
      .res_chan_o (res_chan),
      .res_kind_o (res_kind)
  );

  // MODEL
  // q = |num| 2^17 div den, rounded up when the remainder is at least half of den.
  int ties = 0;
  int overflows = 0;
  int zero_dens = 0;
  int exact_minus_one = 0;
  int near_limit = 0;
  int zeros = 0;

  function automatic void model(ref request_t request);
    wide_t magnitude;
    wide_t scaled;
    wide_t quotient;
    wide_t remainder;
    wide_t den;
    logic  neg;
    neg = request.num < 0;
    if (request.den == '0) begin
      request.ovf  = 1'b1;
      request.quot = neg ? QUOT_MIN : QUOT_MAX;
      zero_dens++;
      return;
    end
    magnitude = neg ? -wide_t'(request.num) : wide_t'(request.num);
    den = wide_t'({1'b0, request.den});
    scaled = magnitude <<< QUOT_FRAC;
    quotient = scaled / den;
    remainder = scaled % den;
    if (2 * remainder == den) ties++;
    if (2 * remainder >= den) quotient = quotient + 1;
    if (quotient >= wide_t'(131000) && quotient <= wide_t'(131200)) near_limit++;
    if (neg ? quotient > wide_t'(131072) : quotient > wide_t'(131071)) begin
      request.ovf  = 1'b1;
      request.quot = neg ? QUOT_MIN : QUOT_MAX;
      overflows++;
    end else begin
      request.ovf  = 1'b0;
      request.quot = neg ? quot_t'(-quotient) : quot_t'(quotient);
      if (request.quot == QUOT_MIN) exact_minus_one++;
      if (quotient == 0) zeros++;
    end
  endfunction

  // OPERANDS
  function automatic den_t random_bits(int width);
    den_t value;
    value = den_t'({$urandom, $urandom});
    if (width <= 0) return '0;
    if (width < OPERAND_W) value = value & ((den_t'(1) << width) - den_t'(1));
    return value;
  endfunction

  function automatic den_t draw_den();
    case ($urandom_range(
        9
    ))
      0: return '0;
      1: return den_t'(1);
      2: return DEN_MAX;
      3: return den_t'(1) << $urandom_range(OPERAND_W - 1);
      default: return random_bits($urandom_range(OPERAND_W, 1)) | den_t'(1);
    endcase
  endfunction

  function automatic num_t signed_of(wide_t magnitude, logic neg);
    wide_t value;
    value = neg ? -magnitude : magnitude;
    if (value > wide_t'(NUM_MAX)) return NUM_MAX;
    if (value < wide_t'(NUM_MIN)) return NUM_MIN;
    return num_t'(value);
  endfunction

  // num close to a target quotient k / 2^17 of den, plus a small error
  function automatic num_t near_ratio(den_t den, int target, int spread);
    wide_t center;
    wide_t error;
    center = (wide_t'({1'b0, den}) * wide_t'(target)) >>> QUOT_FRAC;
    error  = wide_t'($signed($urandom_range(2 * spread))) - wide_t'(spread);
    return signed_of(center + error, 1'b0);
  endfunction

  function automatic void draw(ref request_t request);
    logic neg;
    int   shift;
    int   odd;
    neg = $urandom_range(1) != 0;
    request.den = draw_den();
    case ($urandom_range(
        11
    ))
      0: request.num = '0;
      1: request.num = neg ? NUM_MIN : NUM_MAX;
      2: request.num = neg ? num_t'(-1) : num_t'(1);
      3: request.num = signed_of(wide_t'({1'b0, request.den}), neg);
      4:
      request.num = signed_of(wide_t'({1'b0, request.den}) + wide_t'($urandom_range(2)) - 1, neg);
      5: begin
        request.num = near_ratio(request.den, $urandom_range(131072 + 8, 131072 - 8), 3);
        if (neg) request.num = -request.num;
      end
      6: begin
        // exact half LSB: den = 2^(18 + shift), num an odd multiple of 2^shift
        shift = $urandom_range(OPERAND_W - 20);
        request.den = den_t'(1) << (QUOT_FRAC + 1 + shift);
        odd = $urandom_range(262143) | 1;
        request.num = num_t'(odd) << shift;
        if ($urandom_range(1) != 0) request.num = request.num | (num_t'(1) << (shift + 17));
        if (neg) request.num = -request.num;
      end
      7: begin
        request.num =
            near_ratio(request.den, $urandom_range(131071), request.den > den_t'(1 << 20) ? 2 : 0);
        if (neg) request.num = -request.num;
      end
      8: request.num = num_t'(random_bits($urandom_range(20, 1)));
      default: request.num = num_t'(random_bits($urandom_range(OPERAND_W, 1)));
    endcase
    if (request.num > 0 && neg && $urandom_range(3) == 0) request.num = -request.num;
    request.chan = LANE_IDX_W'($urandom);
    request.kind = KIND_W'($urandom);
    model(request);
  endfunction

  // CHECKER
  request_t pending[$];
  longint cycle = 0;
  int errors = 0;
  int checked = 0;
  int idle_clocks = 0;
  int back_to_back = 0;

  task automatic check_output();
    request_t want;
    if (pending.size() > 0 && pending[0].issued + longint'(LATENCY) == cycle) begin
      want = pending.pop_front();
      if (!res_valid) begin
        errors++;
        if (errors <= 10)
          $display("ERROR: cycle %0d no result for the request of cycle %0d", cycle, want.issued);
      end else if (res_quot !== want.quot || res_ovf !== want.ovf ||
                   res_chan !== want.chan || res_kind !== want.kind) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR: %0d / %0d", want.num, want.den);
          $display("  got  %0d ovf %0b chan %0d kind %0d", res_quot, res_ovf, res_chan, res_kind);
          $display("  want %0d ovf %0b chan %0d kind %0d", want.quot, want.ovf, want.chan,
                   want.kind);
        end
      end
      checked++;
    end else if (res_valid) begin
      errors++;
      if (errors <= 10) $display("ERROR: cycle %0d unexpected result", cycle);
    end
  endtask

  task automatic run(int clocks);
    request_t request;
    int gap;
    gap = 0;
    for (int clock = 0; clock < clocks; clock++) begin
      @(posedge clk);
      #1;
      cycle++;
      check_output();
      if (gap > 0) begin
        gap--;
        req_valid = 1'b0;
        req_num   = num_t'({$urandom, $urandom});
        req_den   = den_t'({$urandom, $urandom});
        idle_clocks++;
      end else begin
        draw(request);
        request.issued = cycle;
        pending.push_back(request);
        if (req_valid) back_to_back++;
        req_valid = 1'b1;
        req_num   = request.num;
        req_den   = request.den;
        req_chan  = request.chan;
        req_kind  = request.kind;
        if ($urandom_range(63) == 0) gap = $urandom_range(20, 1);
      end
    end
  endtask

  // DIRECTED CASES
  // Zero divisors and exact half-LSB ties, each with its result worked out by hand. The model
  // must agree with the hand value, and the design with the model.
  int directed_count = 0;

  task automatic send_directed(num_t num, den_t den, quot_t want_quot, logic want_ovf);
    request_t request;
    @(posedge clk);
    #1;
    cycle++;
    check_output();
    request.num  = num;
    request.den  = den;
    request.chan = LANE_IDX_W'(directed_count);
    request.kind = KIND_W'(directed_count);
    model(request);
    if (request.quot !== want_quot || request.ovf !== want_ovf) begin
      errors++;
      $display("ERROR: model gives %0d ovf %0b for %0d / %0d, by hand %0d ovf %0b", request.quot,
               request.ovf, num, den, want_quot, want_ovf);
    end
    request.issued = cycle;
    pending.push_back(request);
    req_valid = 1'b1;
    req_num   = num;
    req_den   = den;
    req_chan  = request.chan;
    req_kind  = request.kind;
    directed_count++;
  endtask

  task automatic directed_cases();
    den_t half;  // 2^18, so num / den is num / 2 quotient LSBs
    den_t top;  // 2^48
    half = den_t'(1) << (QUOT_FRAC + 1);
    top  = den_t'(1) << (OPERAND_W - 1);

    // zero divisor, saturated toward the numerator's sign, zero counted as positive
    send_directed('0, '0, QUOT_MAX, 1'b1);
    send_directed(num_t'(1), '0, QUOT_MAX, 1'b1);
    send_directed(num_t'(-1), '0, QUOT_MIN, 1'b1);
    send_directed(NUM_MAX, '0, QUOT_MAX, 1'b1);
    send_directed(NUM_MIN, '0, QUOT_MIN, 1'b1);

    // ties away from zero
    send_directed(num_t'(1), half, quot_t'(1), 1'b0);
    send_directed(num_t'(-1), half, quot_t'(-1), 1'b0);
    send_directed(num_t'(3), half, quot_t'(2), 1'b0);
    send_directed(num_t'(-3), half, quot_t'(-2), 1'b0);
    send_directed(num_t'(60), den_t'(3) << 20, quot_t'(3), 1'b0);
    send_directed(num_t'(-60), den_t'(3) << 20, quot_t'(-3), 1'b0);
    send_directed(num_t'(5) <<< 30, top, quot_t'(3), 1'b0);
    send_directed(-(num_t'(5) <<< 30), top, quot_t'(-3), 1'b0);

    // ties at the limits: 131070.5 and -131071.5 fit, 131071.5 and -131072.5 saturate
    send_directed(num_t'(262141), half, QUOT_MAX, 1'b0);
    send_directed(num_t'(-262143), half, QUOT_MIN, 1'b0);
    send_directed(num_t'(262143), half, QUOT_MAX, 1'b1);
    send_directed(num_t'(-262145), half, QUOT_MIN, 1'b1);
    send_directed(num_t'(262143) <<< 30, top, QUOT_MAX, 1'b1);
    send_directed(-(num_t'(262143) <<< 30), top, QUOT_MIN, 1'b0);

    // just below a tie rounds toward zero
    send_directed(num_t'(1), half + den_t'(1), quot_t'(0), 1'b0);
    send_directed(num_t'(-3), half + den_t'(1), quot_t'(-1), 1'b0);

    // exactly representable limits, and one LSB beyond
    send_directed(num_t'(131071), den_t'(1) << QUOT_FRAC, QUOT_MAX, 1'b0);
    send_directed(num_t'(-131072), den_t'(1) << QUOT_FRAC, QUOT_MIN, 1'b0);
    send_directed(num_t'(131072), den_t'(1) << QUOT_FRAC, QUOT_MAX, 1'b1);
    send_directed(num_t'(-131073), den_t'(1) << QUOT_FRAC, QUOT_MIN, 1'b1);

    @(posedge clk);
    #1;
    cycle++;
    check_output();
    req_valid = 1'b0;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    repeat (3) @(posedge clk);
    req_valid = 1'b1;
    #1;
    if (res_valid) begin
      errors++;
      $display("ERROR: result valid in reset");
    end
    req_valid = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;

    directed_cases();
    run(NUM_CLOCKS / 2);

    // Reset with requests in flight drops them.
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (res_valid) begin
      errors++;
      $display("ERROR: result valid after reset");
    end
    pending.delete();
    req_valid = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (LATENCY + 2) begin
      @(posedge clk);
      #1;
      if (res_valid) begin
        errors++;
        $display("ERROR: result from before the reset");
      end
    end
    cycle = cycle + longint'(LATENCY) + 2;

    run(NUM_CLOCKS / 2);
    repeat (LATENCY + 1) begin
      @(posedge clk);
      #1;
      cycle++;
      check_output();
      req_valid = 1'b0;
    end

    $display("checked %0d results, %0d directed, %0d back to back, %0d idle clocks", checked,
             directed_count, back_to_back, idle_clocks);
    $display("ties %0d, overflows %0d, zero divisors %0d, exact -1 %0d, near limit %0d, zero %0d",
             ties, overflows, zero_dens, exact_minus_one, near_limit, zeros);
    if (pending.size() != 0) begin
      errors++;
      $display("ERROR: %0d results missing", pending.size());
    end
    if (checked < NUM_CLOCKS / 2 || ties == 0 || overflows == 0 || zero_dens == 0 ||
        exact_minus_one == 0 || near_limit == 0 || zeros == 0) begin
      errors++;
      $display("ERROR: stimulus did not reach every case");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
