// Whether the builder settings of tic_coef have held since the last start of a build.
module tic_formal_settled
  import tic_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         start_i,
    input  mode_e        mode_i,
    input  stage_ctrls_t stages_i,
    input  bounds_t      bounds_i,
    output logic         settled_o
);

  typedef struct packed {
    mode_e        mode;
    stage_ctrls_t stages;
    bounds_t      bounds;
  } settings_t;

  // Set while mode, stages and bounds have held since the clock of the last start
  settings_t settings;
  settings_t settings_q;
  logic settled_q;

  assign settings  = '{mode: mode_i, stages: stages_i, bounds: bounds_i};
  assign settled_o = settled_q && settings == settings_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q  <= 1'b0;
      settings_q <= '0;
    end else begin
      settled_q  <= start_i || settled_o;
      settings_q <= settings;
    end
  end

endmodule
