// Expected ingest output beats under the pairing rule, shared by the gearbox proof and its twin.
module tic_gearbox_model
  import tic_pkg::*;
(
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   adc_valid_i,
    input  codes_t adc_code_i,
    input  mode_e  mode_i,
    input  logic   drain_i,
    input  beat_t  beat_i,
    output logic   matches_o  // the beat on beat_i is the expected one
);

  localparam int HALF_LANES = NUM_LANES / 2;

  typedef struct packed {
    logic       valid;
    mode_e      mode;
    lane_mask_t invalid;
    lanes_t     data;
  } expect_t;

  function automatic sample_t convert(code_t code, logic valid);
    return valid ? sample_t'({~code[CODE_W-1], code[CODE_W-2:0], CODE_SHIFT'(0)}) : sample_t'(0);
  endfunction

  // PAIRING MODEL
  // A clock outside a drain either completes a beat or, in 8-way mode, opens a pair. A drain
  // discards an open pair, and the first clock after it opens a new one.
  logic pair_open_q;
  logic first_valid_q;
  codes_t first_code_q;
  expect_t expect_now;

  always_comb begin
    expect_now = '0;
    expect_now.mode = mode_i;
    if (!drain_i && mode_i == MODE_16WAY) begin
      expect_now.valid = 1'b1;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        expect_now.data[lane] = convert(adc_code_i[lane], adc_valid_i);
        expect_now.invalid[lane] = !adc_valid_i;
      end
    end else if (!drain_i && pair_open_q) begin
      expect_now.valid = 1'b1;
      for (int lane = 0; lane < HALF_LANES; lane++) begin
        expect_now.data[lane] = convert(first_code_q[2*lane], first_valid_q);
        expect_now.invalid[lane] = !first_valid_q;
        expect_now.data[lane+HALF_LANES] = convert(adc_code_i[2*lane], adc_valid_i);
        expect_now.invalid[lane+HALF_LANES] = !adc_valid_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_open_q   <= 1'b0;
      first_valid_q <= 1'b0;
      first_code_q  <= '0;
    end else begin
      pair_open_q <= !drain_i && mode_i == MODE_8WAY && !pair_open_q;
      if (!pair_open_q) begin
        first_valid_q <= adc_valid_i;
        first_code_q  <= adc_code_i;
      end
    end
  end

  // EXPECTED BEATS
  expect_t [INGEST_LATENCY-1:0] expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
    end else begin
      expect_q <= {expect_q[INGEST_LATENCY-2:0], expect_now};
    end
  end

  // GEARBOX RULE
  expect_t expect_out;

  assign expect_out = expect_q[INGEST_LATENCY-1];
  assign matches_o = beat_i.side.valid == expect_out.valid && beat_i.data == expect_out.data &&
      beat_i.side.invalid == expect_out.invalid &&
      (!expect_out.valid || (beat_i.side.slot && beat_i.side.mode == expect_out.mode));

endmodule
