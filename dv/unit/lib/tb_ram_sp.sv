// Unit test of tic_ram_sp: random writes and reads against a reference array.
module tb_ram_sp;

  localparam int WORDS = 256;
  localparam int WIDTH = 256;
  localparam int ADDR_W = $clog2(WORDS);

  logic clk = 1'b0;
  logic ce = 1'b0;
  logic we = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] reference[WORDS];
  logic [WORDS-1:0] written = '0;
  logic read_pending = 1'b0;
  logic [WIDTH-1:0] read_expected;
  int passed = 0;
  int failed = 0;
  int reads_checked = 0;

  tic_ram_sp #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) dut (
      .clk_i  (clk),
      .ce_i   (ce),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  always #1 clk = ~clk;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int part = 0; part < WIDTH / 32; part++) word[part*32+:32] = $urandom;
    return word;
  endfunction

  initial begin
    for (int step = 0; step < 20000; step++) begin
      @(posedge clk);
      #0.1;

      // the word read at the last edge is on rdata_o now
      if (read_pending) begin
        if (rdata === read_expected) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 10) $display("%0t read %h, expected %h", $time, rdata, read_expected);
        end
        reads_checked++;
      end

      ce = ($urandom % 4) != 0;
      we = ce && (($urandom % 3) == 0 || step < 300);
      addr = ADDR_W'($urandom);
      wdata = random_word();

      // a write returns the old word
      read_pending = ce && written[addr];
      read_expected = reference[addr];
      if (we) begin
        reference[addr] = wdata;
        written[addr]   = 1'b1;
      end
    end

    if (reads_checked < 5000) begin
      $display("too few reads checked: %0d", reads_checked);
      failed++;
    end
    $display("tb_ram_sp: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ram_sp failed");
    $finish;
  end

endmodule
