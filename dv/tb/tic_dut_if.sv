interface tic_dut_if (
    input logic clk
);

  // SAMPLE POINT
  // Inputs change at the falling edge and everything is sampled shortly before the rising
  // edge, so values read there are exactly those the design registers at that edge.
  localparam int HALF_PERIOD_PS = 1042;
  localparam int SAMPLE_LEAD_PS = 50;

  int unsigned cycle;  // index of the present clock cycle
  logic stream_8way;  // the scoreboard is inside an 8-way run of beats

  // RESETS AND MODES
  logic rst_n;
  logic presetn;
  logic test_mode;

  // CONVERTER
  logic adc_valid;
  logic [191:0] adc_code;
  logic [15:0] adc_ovr;
  logic [255:0] osc_phase;
  logic ext_interf;

  // STREAM
  logic tvalid;
  logic [255:0] tdata;
  logic [23:0] tuser;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // PROBES (unit ports of doc/units.rst, driven from the testbench top)
  logic coef_swap;
  logic coef_bank_sel;
  logic [7:0] coef_epoch;
  tic_pkg::store_t coef_store;
  tic_pkg::bank_t coef_bank_a;
  tic_pkg::bank_t coef_bank_b;
  logic guard_start;
  logic framer_abort;
  logic framer_hold;
  logic framer_last;

  // one falling edge, where the testbench changes inputs
  task automatic drive_point();
    @(negedge clk);
  endtask

  // sample point of the present cycle, called from its falling edge
  task automatic sample_point();
    #((HALF_PERIOD_PS - SAMPLE_LEAD_PS) * 1ps);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

endinterface
