// Proof harness of the bank timing of tic_coef, checked against the beats in flight.
module tic_formal_coef_bank
  import tic_pkg::*;
  import tic_formal_coef_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input coef_inputs_t inputs_i
);

  logic  swap;
  logic  bank_sel;
  bank_t bank_a;
  bank_t bank_b;

  tic_formal_coef_unit u_unit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .inputs_i     (inputs_i),
      .build_busy_o (),
      .swap_o       (swap),
      .bank_sel_o   (bank_sel),
      .epoch_o      (),
      .bank_a_o     (bank_a),
      .bank_b_o     (bank_b),
      .store_o      (),
      .clamp_count_o()
  );

  // STAMPED BEATS
  logic [1:0] in_flight;

  tic_formal_flight u_flight (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .bank_sel_i (bank_sel),
      .in_flight_o(in_flight)
  );

  // BANK MARKS
  // The builder output is cut to a free value in this proof, so any write can change any
  // bit. Bit 0 of every field of every lane therefore shows every write, and only those
  // bits are kept, which leaves the proof a few hundred flops.
  typedef logic [4:0] field_marks_t;  // gain, offset, r, q, c
  typedef field_marks_t [NUM_LANES-1:0] bank_marks_t;

  function automatic bank_marks_t marks(bank_t bank);
    bank_marks_t value;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      value[lane] = {
        bank[lane].gain[0], bank[lane].offset[0], bank[lane].r[0], bank[lane].q[0], bank[lane].c[0]
      };
    end
    return value;
  endfunction

  bank_marks_t marks_a;
  bank_marks_t marks_b;

  assign marks_a = marks(bank_a);
  assign marks_b = marks(bank_b);

  // PREVIOUS CLOCK
  logic prev_valid_q;
  bank_marks_t prev_marks_a_q;
  bank_marks_t prev_marks_b_q;
  logic prev_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
    end else begin
      prev_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    prev_marks_a_q <= marks_a;
    prev_marks_b_q <= marks_b;
    prev_sel_q <= bank_sel;
  end

  // PROPERTIES
  logic check;

  assign check = rst_ni && prev_valid_q;

  always_comb begin
    if (check) begin
      if (in_flight[0]) bank_a_stable_in_flight : assert (marks_a == prev_marks_a_q);
      if (in_flight[1]) bank_b_stable_in_flight : assert (marks_b == prev_marks_b_q);
      if (marks_a != prev_marks_a_q) bank_a_written_by_swap : assert (swap && !bank_sel);
      if (marks_b != prev_marks_b_q) bank_b_written_by_swap : assert (swap && bank_sel);
      select_flips_on_swap : assert ((bank_sel != prev_sel_q) == swap);
    end
  end

endmodule
