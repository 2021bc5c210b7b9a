class tic_stream_monitor;

  virtual tic_dut_if vif;
  tic_scoreboard sb;
  tic_coverage cov;
  tic_ref_pkg::tic_ref_interf_sync interf_sync;

  // recent output history for directed checks
  bit tvalid_at[int unsigned];
  logic [255:0] tdata_at[int unsigned];
  logic [23:0] tuser_at[int unsigned];
  logic [191:0] code_at[int unsigned];
  bit irq_at[int unsigned];
  int unsigned keep_cycles = 4096;
  bit apb_trace;
  bit swap_cycle_valid;  // u_coef swapped in the previous cycle
  int unsigned reset_clocks;  // clocks with both reset pins low, up to the power-up bound

  function new(virtual tic_dut_if vif, tic_scoreboard sb);
    this.vif = vif;
    this.sb = sb;
    cov = new(vif, sb);
    interf_sync = new();
    apb_trace = $test$plusargs("APB_TRACE");
  endfunction

  task automatic run();
    forever begin
      int unsigned k;
      tic_ref_pkg::ref_clock_t clock_in;
      vif.drive_point();
      vif.sample_point();
      k = vif.cycle;
      clock_in.adc_valid = vif.adc_valid;
      clock_in.code = vif.adc_code;
      clock_in.ovr = vif.adc_ovr;
      clock_in.interf = interf_sync.step(vif.ext_interf);
      if (vif.rst_n !== 1'b1) interf_sync.reset();

      // Outputs carry no meaning at power-up until both domains have entered reset, three
      // clocks after the pins fall, so nothing is checked before the pins were low for four.
      if (reset_clocks < 4) begin
        reset_clocks = (vif.rst_n === 1'b0 && vif.presetn === 1'b0) ? reset_clocks + 1 : 0;
        continue;
      end

      tvalid_at[k] = (vif.tvalid === 1'b1);
      tdata_at[k] = vif.tdata;
      tuser_at[k] = vif.tuser;
      code_at[k] = vif.adc_code;
      irq_at[k] = vif.irq;
      if (k >= keep_cycles && tvalid_at.exists(k - keep_cycles)) begin
        tvalid_at.delete(k - keep_cycles);
        tdata_at.delete(k - keep_cycles);
        tuser_at.delete(k - keep_cycles);
        code_at.delete(k - keep_cycles);
        irq_at.delete(k - keep_cycles);
      end

      if (apb_trace && (vif.psel || !vif.presetn || !vif.rst_n))
        $display(
            "apb cycle %0d: presetn %b rst_n %b psel %b penable %b pwrite %b paddr %03h pready %b pslverr %b prdata %08h",
            k,
            vif.presetn,
            vif.rst_n,
            vif.psel,
            vif.penable,
            vif.pwrite,
            vif.paddr,
            vif.pready,
            vif.pslverr,
            vif.prdata
        );
      // u_coef is read one clock after its swap, when select, epoch and store have settled
      if (swap_cycle_valid)
        sb.design_swap(k, int'(vif.coef_epoch), vif.coef_bank_sel, vif.coef_store,
                       vif.coef_bank_sel ? vif.coef_bank_b : vif.coef_bank_a);
      swap_cycle_valid = (vif.coef_swap === 1'b1) && (vif.rst_n === 1'b1);
      if (vif.guard_start === 1'b1) sb.design_guard(k);
      if (vif.rst_n === 1'b1)
        sb.design_framer(k, vif.framer_abort === 1'b1, vif.framer_hold === 1'b1,
                         vif.framer_last === 1'b1);

      sb.sample(k, clock_in, vif.osc_phase, vif.tvalid === 1'b1, vif.tdata, vif.tuser);
      cov.sample(k);
      vif.stream_8way = sb.seg_open && sb.seg_mode == tic_pkg::MODE_8WAY;
    end
  endtask

endclass
