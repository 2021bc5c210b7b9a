class tic_apb_agent;

  virtual tic_dut_if vif;
  int wait_limit = 64;
  int unsigned transfers;
  int unsigned errors_seen;
  int unsigned last_end_cycle;  // cycle whose rising edge completed the last transfer
  int unsigned generation;  // counts setup phases

  function new(virtual tic_dut_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // RAW TRANSFER
  // Returns at the sample point of the completing cycle. The bus goes idle just after the next
  // falling edge unless another transfer has driven its setup phase on that edge, so
  // back-to-back calls run without idle cycles.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits = 0;
    int unsigned ended;
    vif.drive_point();
    generation++;
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : 32'h0;
    vif.pstrb = write ? strb : 4'h0;
    vif.pprot = 3'($urandom_range(0, 7));

    vif.drive_point();
    vif.penable = 1'b1;
    forever begin
      vif.sample_point();
      if (vif.pready === 1'b1) break;
      if (vif.pready !== 1'b0) tb_fail($sformatf("apb: pready is %b", vif.pready));
      waits++;
      if (waits > wait_limit)
        $fatal(1, "apb: no pready after %0d wait states at 0x%03h", waits, addr);
      vif.drive_point();
    end
    rdata = vif.prdata;
    err   = vif.pslverr;
    if (err !== 1'b0 && err !== 1'b1) tb_fail($sformatf("apb: pslverr is %b", err));
    transfers++;
    if (err) errors_seen++;
    last_end_cycle = vif.cycle;
    ended = generation;
    fork
      begin
        vif.drive_point();
        #1ps;
        if (generation == ended) idle();
      end
    join_none
  endtask

  // CHECKED ACCESSES
  task automatic write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                       bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit err;
    transfer(1'b1, addr, data, strb, rdata, err);
    if (err != expect_err)
      tb_fail($sformatf(
              "apb: write 0x%03h = 0x%08h strb %b, pslverr %0d, expected %0d",
              addr,
              data,
              strb,
              err,
              expect_err
              ));
  endtask

  task automatic read(logic [11:0] addr, output logic [31:0] data, input bit expect_err = 1'b0);
    bit err;
    transfer(1'b0, addr, 32'h0, 4'h0, data, err);
    if (err != expect_err)
      tb_fail($sformatf("apb: read 0x%03h, pslverr %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic read_check(logic [11:0] addr, logic [31:0] expected,
                            logic [31:0] mask = 32'hFFFF_FFFF, string what = "");
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      tb_fail($sformatf(
              "apb: read 0x%03h %s = 0x%08h, expected 0x%08h (mask 0x%08h)",
              addr,
              what,
              data,
              expected,
              mask
              ));
  endtask

  // transfer whose error flag is returned instead of checked
  task automatic try_write(logic [11:0] addr, logic [31:0] data, output bit err,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    transfer(1'b1, addr, data, strb, rdata, err);
  endtask

  task automatic try_read(logic [11:0] addr, output logic [31:0] data, output bit err);
    transfer(1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

endclass
