// rec_env: port models around idn_rec.
// Function: three queued sources (sector results, scheduler events, DMA events) that present
//   each entry with random gaps and hold it until taken; pulses for the command snoop and
//   the abort (the decode-job landing snoop is driven by the tests); four monitors
//   (deliveries, frees, retry requests, completions) that record every transfer with its
//   cycle, and a count of error log events. Output readies take random back-pressure (bp_pct); the
//   delivery ready is also gated by dlv_allow (-1: open; n >= 0: n more transfers), which
//   models a DMA that cannot take deliveries, and the retry ready by rtr_allow (likewise: a
//   scheduler port that does not take a request). Every cycle with a completion presented
//   is recorded (cpl_seen) with its tag.
class rec_env;
  virtual idn_rec_if vif;
  idn_sec_res_t sec_q[$];
  idn_op_ev_t ev_q[$];
  idn_dma_ev_t dev_q[$];
  rec_xfer #(idn_deliver_t) dlv_log[$];
  rec_xfer #(idn_free_req_t) free_log[$];
  rec_xfer #(idn_tag_t) cpl_seen[$];  // completions presented (valid), each cycle
  rec_xfer #(idn_retry_req_t) rtr_log[$];
  rec_xfer #(idn_cpl_req_t) cpl_log[$];
  rec_xfer #(idn_xor_poison_t) xp_log[$];  // XOR poisons
  int unsigned bp_pct;
  int unsigned gap_pct;
  int dlv_allow;
  int rtr_allow;
  int n_err;  // error log events

  function new(virtual idn_rec_if vif);
    this.vif  = vif;
    bp_pct    = 30;
    gap_pct   = 30;
    dlv_allow = -1;
    rtr_allow = -1;
    n_err     = 0;
  endfunction

  task idle_inputs();
    vif.cmd           = '0;
    vif.cmd_valid     = 1'b0;
    vif.dec_job       = '0;
    vif.dec_land      = '0;
    vif.sec_res       = '0;
    vif.sec_res_valid = 1'b0;
    vif.ev            = '0;
    vif.ev_valid      = 1'b0;
    vif.dma_ev        = '0;
    vif.dma_ev_valid  = 1'b0;
    vif.deliver_ready = 1'b0;
    vif.free_ready    = 1'b0;
    vif.retry_ready   = 1'b0;
    vif.cpl_ready     = 1'b0;
    vif.cb_ready      = 1'b1;  // the scheduler's copyback port is always ready
    vif.abort_valid   = 1'b0;
    vif.abort_tag     = '0;
  endtask

  function bit rnd_ready();
    return $urandom_range(99) >= bp_pct;
  endfunction

  // Each source: at the clock edge a presented entry is taken if ready was high; between
  // edges the next entry is presented (after a random gap) and held.
  task run_sec();
    bit on = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (on && vif.sec_res_ready) begin
        void'(sec_q.pop_front());
        on = 1'b0;
      end
      @(negedge vif.clk);
      if (!on && (sec_q.size() != 0) && ($urandom_range(99) >= gap_pct)) on = 1'b1;
      vif.sec_res_valid = on;
      vif.sec_res       = on ? sec_q[0] : '0;
    end
  endtask

  task run_ev();
    bit on = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (on && vif.ev_ready) begin
        void'(ev_q.pop_front());
        on = 1'b0;
      end
      @(negedge vif.clk);
      if (!on && (ev_q.size() != 0) && ($urandom_range(99) >= gap_pct)) on = 1'b1;
      vif.ev_valid = on;
      vif.ev       = on ? ev_q[0] : '0;
    end
  endtask

  task run_dev();
    bit on = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (on && vif.dma_ev_ready) begin
        void'(dev_q.pop_front());
        on = 1'b0;
      end
      @(negedge vif.clk);
      if (!on && (dev_q.size() != 0) && ($urandom_range(99) >= gap_pct)) on = 1'b1;
      vif.dma_ev_valid = on;
      vif.dma_ev       = on ? dev_q[0] : '0;
    end
  endtask

  // Monitors and ready back-pressure.
  task run_out();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n) begin
        if (vif.deliver_valid && vif.deliver_ready) begin
          rec_xfer #(idn_deliver_t) x = new(vif.deliver, vif.cycle);
          dlv_log.push_back(x);
          if (dlv_allow > 0) dlv_allow--;
        end
        if (vif.free_valid && vif.free_ready) begin
          rec_xfer #(idn_free_req_t) x = new(vif.free, vif.cycle);
          free_log.push_back(x);
        end
        if (vif.retry_valid && vif.retry_ready) begin
          rec_xfer #(idn_retry_req_t) x = new(vif.retry, vif.cycle);
          rtr_log.push_back(x);
          if (rtr_allow > 0) rtr_allow--;
        end
        if (vif.err_ev_valid) n_err++;
        if (vif.xpoison_valid) begin
          rec_xfer #(idn_xor_poison_t) x = new(vif.xpoison, vif.cycle);
          xp_log.push_back(x);
        end
        if (vif.cpl_valid) begin
          rec_xfer #(idn_tag_t) x = new(vif.cpl.tag, vif.cycle);
          cpl_seen.push_back(x);
        end
        if (vif.cpl_valid && vif.cpl_ready) begin
          rec_xfer #(idn_cpl_req_t) x = new(vif.cpl, vif.cycle);
          cpl_log.push_back(x);
        end
      end
      @(negedge vif.clk);
      vif.deliver_ready = (dlv_allow != 0) && rnd_ready();
      vif.free_ready    = rnd_ready();
      vif.retry_ready   = (rtr_allow != 0) && rnd_ready();
      vif.cpl_ready     = rnd_ready();
    end
  endtask

  task start();
    fork
      run_sec();
      run_ev();
      run_dev();
      run_out();
    join_none
  endtask

  // Pulses, driven between edges for one cycle.
  task cmd(idn_cmd_t c);
    @(negedge vif.clk);
    vif.cmd       = c;
    vif.cmd_valid = 1'b1;
    @(negedge vif.clk);
    vif.cmd_valid = 1'b0;
  endtask

  task abort(idn_tag_t tag);
    @(negedge vif.clk);
    vif.abort_valid = 1'b1;
    vif.abort_tag   = tag;
    @(negedge vif.clk);
    vif.abort_valid = 1'b0;
  endtask

  function bit inputs_idle();
    return (sec_q.size() == 0) && (ev_q.size() == 0) && (dev_q.size() == 0) &&
        !vif.sec_res_valid && !vif.ev_valid && !vif.dma_ev_valid;
  endfunction
endclass
