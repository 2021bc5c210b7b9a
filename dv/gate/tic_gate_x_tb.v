// Reset test of the synthesized tic_top from an unknown power-up state, for Icarus.
`timescale 1ps / 1ps
module tic_gate_x_tb;

  localparam integer HALF_PERIOD = 1042;
  localparam integer RESET_CLOCKS = 4;  // shortest reset pulse, doc/interface.rst "Resets"
  localparam integer RUN_CLOCKS = 120;  // more than the 53 clocks of latency
  localparam integer READY_LIMIT = 16;

  localparam [11:0] ADDR_CTRL = 12'h004;
  localparam [11:0] ADDR_STATUS = 12'h080;
  localparam [11:0] ADDR_LIVE_GAIN = 12'h200;

  // CLOCK AND PORTS
  reg clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  reg          rst_n;
  reg          presetn;
  reg          adc_valid;
  reg  [191:0] adc_code;
  reg  [ 15:0] adc_ovr;
  reg  [255:0] osc_phase;
  reg          psel;
  reg          penable;
  reg          pwrite;
  reg  [ 11:0] paddr;
  wire         tvalid;
  wire [255:0] tdata;
  wire [ 23:0] tuser;
  wire [ 31:0] prdata;
  wire         pready;
  wire         pslverr;
  wire         irq;

  tic_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .presetn_i      (presetn),
      .test_mode_i    (1'b0),
      .adc_valid_i    (adc_valid),
      .adc_code_i     (adc_code),
      .adc_ovr_i      (adc_ovr),
      .osc_phase_i    (osc_phase),
      .ext_interf_i   (1'b0),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (32'h0),
      .pstrb_i        (4'h0),
      .pprot_i        (3'b000),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  // STIMULUS
  // Inputs change at the falling edge. The converter sends a known ramp on every lane from
  // the start, so that the stream carries known beats once the pipeline has filled.
  integer cycle = 0;
  integer lane;
  reg [11:0] code;
  reg [15:0] phase_word;
  always @(negedge clk) begin
    cycle <= cycle + 1;
    for (lane = 0; lane < 16; lane = lane + 1) begin
      code = cycle * 37 + lane * 211;
      phase_word = (cycle + lane) * 4096;
      adc_code[12*lane+:12] <= code;
      osc_phase[16*lane+:16] <= phase_word;
    end
  end

  // CHECKS
  // Every control output is sampled 50 ps before each rising edge while checking is on.
  reg checking = 1'b0;
  reg read_done = 1'b0;
  integer errors = 0;
  integer reads = 0;
  reg [8*16-1:0] phase = "power-up";

  task report(input [8*24-1:0] what, input [255:0] value);
    begin
      errors = errors + 1;
      if (errors <= 40)
        $display("%%Error: %0s, clock %0d: %0s unknown (%h)", phase, cycle, what, value);
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      #(HALF_PERIOD - 50);
      if (checking) begin
        if (^tvalid === 1'bx) report("m_axis_tvalid_o", tvalid);
        if (^tuser === 1'bx) report("m_axis_tuser_o", tuser);
        if (^pready === 1'bx) report("pready_o", pready);
        if (^pslverr === 1'bx) report("pslverr_o", pslverr);
        if (^irq === 1'bx) report("irq_o", irq);
        if (psel && penable && !pwrite && pready === 1'b1) begin
          if (^prdata === 1'bx) report("prdata_o", prdata);
          reads = reads + 1;
        end
      end
    end
  end

  // APB READ
  // Called at a falling edge, so the setup phase is the next clock. pready is sampled where
  // the checks sample, and the transfer ends at the edge after the one at which it is high.
  task apb_read(input [11:0] address);
    integer waited;
    begin
      psel <= 1'b1;
      penable <= 1'b0;
      pwrite <= 1'b0;
      paddr <= address;
      @(negedge clk);
      penable <= 1'b1;
      waited = 0;
      #(HALF_PERIOD - 50);
      while (pready !== 1'b1 && waited < READY_LIMIT) begin
        waited = waited + 1;
        #(2 * HALF_PERIOD);
      end
      if (pready !== 1'b1) begin
        errors = errors + 1;
        $display("%%Error: %0s, clock %0d: read of 0x%03h not answered in %0d clocks", phase,
                 cycle, address, READY_LIMIT);
      end else begin
        $display("%0s, clock %0d: read 0x%03h = %h, pslverr %b", phase, cycle, address, prdata,
                 pslverr);
      end
      @(negedge clk);
      psel <= 1'b0;
      penable <= 1'b0;
    end
  endtask

  // One reset pulse of the selected pins, a read whose setup phase is the first clock after the
  // release, and a run of RUN_CLOCKS. Checking is off while a pin is low.
  task reset_pulse(input core, input registers, input [11:0] address);
    begin
      checking = 1'b0;
      @(negedge clk);
      if (core) rst_n <= 1'b0;
      if (registers) presetn <= 1'b0;
      repeat (RESET_CLOCKS) @(negedge clk);
      rst_n   <= 1'b1;
      presetn <= 1'b1;
      checking = 1'b1;
      apb_read(address);
      apb_read(ADDR_STATUS);
      repeat (RUN_CLOCKS) @(negedge clk);
    end
  endtask

  // SEQUENCE
  initial begin
    rst_n = 1'b0;
    presetn = 1'b0;
    adc_valid = 1'b1;
    adc_ovr = 16'h0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'h0;

    phase = "power-up";
    reset_pulse(1'b1, 1'b1, ADDR_CTRL);
    phase = "rst_ni alone";
    reset_pulse(1'b1, 1'b0, ADDR_LIVE_GAIN);
    phase = "presetn_i alone";
    reset_pulse(1'b0, 1'b1, ADDR_CTRL);
    phase = "both";
    reset_pulse(1'b1, 1'b1, ADDR_LIVE_GAIN);

    if (reads != 8) begin
      errors = errors + 1;
      $display("%%Error: %0d reads completed, expected 8", reads);
    end
    if (errors == 0) $display("PASS gatesim-x: %0d clocks, %0d reads", cycle, reads);
    else $display("FAIL gatesim-x: %0d errors", errors);
    $finish;
  end

endmodule
