// Registered adder tree of signed terms, four operands per level.
`include "tic_assert.svh"

module tic_skew_tree
  import tic_skew_pkg::*;
#(
    parameter int WIDTH = 32,
    parameter int COUNT = 1,
    parameter int LEVELS = 0,
    parameter logic [COUNT-1:0] NEGATE = '0  // terms subtracted at the first level
) (
    /* verilator lint_off UNUSEDSIGNAL */  // the leaf level has no register
    input  logic             clk_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [WIDTH-1:0] term_i[COUNT],
    output logic [WIDTH-1:0] sum_o
);

  localparam int GROUPS = (COUNT + TREE_FANIN - 1) / TREE_FANIN;

  if (LEVELS == 0) begin : g_leaf

    assign sum_o = term_i[0];

    `TIC_ASSERT_INIT(leaf_single, COUNT == 1 && NEGATE == '0)

  end else begin : g_level

    logic [WIDTH-1:0] group_q[GROUPS];

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      localparam int FIRST = g * TREE_FANIN;
      localparam int SIZE = (COUNT - FIRST < TREE_FANIN) ? COUNT - FIRST : TREE_FANIN;

      logic [WIDTH-1:0] group_d;

      always_comb begin
        group_d = '0;
        for (int i = 0; i < SIZE; i++) begin
          if (NEGATE[FIRST+i]) begin
            group_d = group_d - term_i[FIRST+i];
          end else begin
            group_d = group_d + term_i[FIRST+i];
          end
        end
      end

      always_ff @(posedge clk_i) begin
        group_q[g] <= group_d;
      end
    end

    tic_skew_tree #(
        .WIDTH (WIDTH),
        .COUNT (GROUPS),
        .LEVELS(LEVELS - 1)
    ) u_next (
        .clk_i (clk_i),
        .term_i(group_q),
        .sum_o (sum_o)
    );

    `TIC_ASSERT_INIT(levels_cover_terms, tree_depth(COUNT) <= LEVELS)

  end

endmodule
