// xor_test: the XOR engine tests, selected by +test=<scenario> (default: the name less its
//   configuration suffix). Every test runs in both configurations.
// Function:
//   xor_b2b     every context cleared by its first accumulate, then four member pages per
//               context, every sector index, from both streams interleaved at full rate;
//               status and read-out of every context against the model.
//   xor_hazard  read-modify-write hazards on one context word: both streams on the same
//               words in the same cycles, one stream repeating a word back to back and at
//               distances 2, 3 and 4 words.
//   xor_bp      random idle cycles on both streams, random words of every context, the
//               read-out under 50 % back-pressure.
//   xor_clear   clear of an idle context holding data (all zero after, cycles measured),
//               clear by the first accumulate of a stripe, words of another context held
//               during a clear.
//   xor_poison  poisoned after reset; poison port during an accumulate (uncorrectable read,
//               AXI error), abort (poison with cancel); read-out of a poisoned context is one
//               poisoned beat; clear resets the poison.
//   xor_count   count up per accumulate, down per last word and per cancel; a read-out and a
//               clear wait while the count is non-zero, an accumulate does not.
//   xor_reset   reset under stream and read-out traffic, then state, poison and a full
//               accumulate and read-out again.
//   xor_tput    one word per cycle on one stream with no stall (measured in cycles), read-out
//               at one word per cycle, both streams together.
//   xor_random  random accumulates with their words in random order, with and without
//               clear, aborts, poisons, clears and read-outs on every context, idle cycles on
//               the streams and back-pressure on the read-out.
//   xor_outcome accumulates registered with their outcome: a read-out and a clear wait for
//               the outcomes after every last word is in; an outcome with poison in the
//               cycle that ends the wait makes the read-out one poisoned beat; a clean one
//               leaves the data; an outcome with cancel ends an accumulate without its last
//               word.
//   xor_s1_cancel a read's words on stream 1, then its outcome with cancel and the next
//               stripe's clear right behind: the words sent before the cancel belong to the
//               cancelled stripe, the next stripe's read-out holds only its own words. With
//               two or more contexts a read-out of another context holds the words in the
//               engine's stream input while the cancel and the clear come (one context:
//               nothing holds them, the words are in flight for a few cycles only).
class xor_test;
  virtual idn_xor_if vif;
  string             name;
  string             test;
  xor_sb             sb;
  xor_model          model;
  xor_stream         str                                                         [N_STR];
  xor_ro_sink        sink;
  process            procs                                                       [    $];
  bit                outc_mode;  // accumulates are registered with their outcome

  function new(virtual idn_xor_if vif, string name);
    this.vif  = vif;
    this.name = name;
    sb        = new(name);
    model     = new();
    for (int i = 0; i < N_STR; i++) str[i] = new(vif, model, i);
    sink = new(vif, sb);
  endfunction

  function void idle_all();
    vif.cmd          = '0;
    vif.cmd_valid    = 1'b0;
    vif.poison       = '0;
    vif.poison_valid = 1'b0;
    vif.pout         = '0;
    vif.pout_valid   = 1'b0;
    vif.ro_ready     = 1'b0;
    foreach (str[i]) str[i].idle();
  endfunction

  task start_agents();
    foreach (procs[i]) procs[i].kill();
    procs.delete();
    foreach (str[i]) begin
      automatic int j = i;
      fork
        begin
          procs.push_back(process::self());
          str[j].run();
        end
      join_none
    end
    fork
      begin
        procs.push_back(process::self());
        sink.run();
      end
    join_none
    #0;
  endtask

  task reset_dut();
    foreach (procs[i]) procs[i].kill();
    procs.delete();
    vif.rst_n = 1'b0;
    idle_all();
    model.reset();
    foreach (str[i]) str[i].flush();
    sink.flush();
    sink.expect_beats = 1'b0;
    repeat (4) @(posedge vif.clk);
    #1 vif.rst_n = 1'b1;
    start_agents();
    @(negedge vif.clk);
  endtask

  // One command; returns the cycle of its handshake. The model takes it at the handshake.
  task automatic cmd(idn_pkg::idn_xor_op_e op, int unsigned ctx, bit clear,
                     output longint unsigned at);
    @(negedge vif.clk);
    vif.cmd.op    = op;
    vif.cmd.ctx   = idn_pkg::IDN_XCTX_W'(ctx);
    vif.cmd.clear = clear;
    vif.cmd.outc  = (op == idn_pkg::IDN_XOR_ACC) && outc_mode;
    vif.cmd_valid = 1'b1;
    do @(posedge vif.clk); while (!vif.cmd_ready);
    at = vif.cycle;
    if (op == idn_pkg::IDN_XOR_ACC) model.cnt[ctx]++;
    if ((op == idn_pkg::IDN_XOR_ACC) && outc_mode) model.ocnt[ctx]++;
    if (clear || (op == idn_pkg::IDN_XOR_CLEAR)) model.clear(ctx);
    @(negedge vif.clk);
    vif.cmd_valid = 1'b0;
  endtask

  task automatic acc(int unsigned ctx, bit clear = 1'b0);
    longint unsigned at;
    cmd(idn_pkg::IDN_XOR_ACC, ctx, clear, at);
  endtask

  task automatic clear(int unsigned ctx, output longint unsigned at);
    cmd(idn_pkg::IDN_XOR_CLEAR, ctx, 1'b0, at);
  endtask

  task automatic poison(int unsigned ctx, bit cancel);
    @(negedge vif.clk);
    vif.poison.ctx    = idn_pkg::IDN_XCTX_W'(ctx);
    vif.poison.cancel = cancel;
    vif.poison_valid  = 1'b1;
    @(posedge vif.clk);
    model.poisoned[ctx] = 1'b1;
    if (cancel) model.cnt[ctx]--;
    @(negedge vif.clk);
    vif.poison_valid = 1'b0;
  endtask

  // The outcome of one accumulate registered with its outcome (the recovery engine's port).
  task automatic outcome(int unsigned ctx, bit psn, bit cancel);
    @(negedge vif.clk);
    vif.pout        = '0;
    vif.pout.ctx    = idn_pkg::IDN_XCTX_W'(ctx);
    vif.pout.cancel = cancel;
    vif.pout.done   = 1'b1;
    vif.pout.clean  = !psn;
    vif.pout_valid  = 1'b1;
    @(posedge vif.clk);
    if (psn) model.poisoned[ctx] = 1'b1;
    if (cancel) model.cnt[ctx]--;
    model.ocnt[ctx]--;
    @(negedge vif.clk);
    vif.pout_valid = 1'b0;
  endtask

  // Waits until both streams sent their queues and the last words are written.
  task wait_streams();
    while (!str[0].empty() || !str[1].empty() || vif.sw_valid[0] || vif.sw_valid[1]) begin
      @(negedge vif.clk);
    end
    repeat (8) @(negedge vif.clk);
  endtask

  task wait_sweeps();
    for (int c = 0; c < NCTX; c++) begin
      while (vif.st[c].busy) @(negedge vif.clk);
    end
  endtask

  // Status of every context against the model, once no clear or read-out runs.
  task check_status(string where);
    wait_sweeps();
    for (int c = 0; c < NCTX; c++) begin
      idn_pkg::idn_xor_state_e exp_state;
      idn_pkg::idn_xor_st_t st = vif.st[c];
      int exp_cnt = (model.ocnt[c] > model.cnt[c]) ? model.ocnt[c] : model.cnt[c];
      exp_state = model.poisoned[c] ? idn_pkg::IDN_XST_POISONED :
          (exp_cnt != 0) ? idn_pkg::IDN_XST_ACC : idn_pkg::IDN_XST_IDLE;
      if ((32'(st.cnt) != exp_cnt) || (st.cnt_zero != (exp_cnt == 0)) ||
          (st.state != exp_state) || st.busy) begin
        sb.fail($sformatf(
                "%s: context %0d cnt %0d zero %0d state %0d busy %0d, expected cnt %0d state %0d",
                where,
                c,
                st.cnt,
                st.cnt_zero,
                st.state,
                st.busy,
                exp_cnt,
                exp_state
                ));
      end
    end
  endtask

  // Read-out of a context against the model at the command's handshake; returns the
  // cycles from the handshake to the last beat.
  task automatic readout(int unsigned ctx, output longint unsigned took);
    buf_word_t exp[];
    bit psn;
    int unsigned n;
    longint unsigned at;
    sink.flush();
    sink.expect_beats = 1'b1;
    cmd(idn_pkg::IDN_XOR_READOUT, ctx, 1'b0, at);
    psn = model.poisoned[ctx];
    exp = new[CW];
    for (int k = 0; k < CW; k++) exp[k] = model.word(ctx, k);
    n = psn ? 1 : CW;
    while (sink.ro.size() < n) @(negedge vif.clk);
    took = sink.cyc[n-1] - at;
    for (int k = 0; k < n; k++) begin
      idn_pkg::idn_xor_ro_t r = sink.ro[k];
      if (psn) begin
        if (!r.poison || !r.last)
          sb.fail($sformatf("context %0d: poisoned read-out beat %p", ctx, r));
      end else begin
        if (r.poison || (32'(r.sect) != k / DWORDS) || (32'(r.word) != k % DWORDS) ||
            (r.last != (k == CW - 1)))
          sb.fail($sformatf("context %0d: read-out beat %0d header %p", ctx, k, r));
        if (sink.data[k] !== exp[k])
          sb.fail($sformatf(
                  "context %0d: read-out word %0d (sector %0d word %0d) %h, expected %h",
                  ctx,
                  k,
                  k / DWORDS,
                  k % DWORDS,
                  sink.data[k],
                  exp[k]
                  ));
      end
    end
    repeat (8) @(negedge vif.clk);
    if (sink.ro.size() != n)
      sb.fail($sformatf("context %0d: %0d read-out beats, expected %0d", ctx, sink.ro.size(), n));
    sink.expect_beats = 1'b0;
    sink.flush();
  endtask

  task readout_all();
    longint unsigned took;
    for (int c = 0; c < NCTX; c++) readout(c, took);
  endtask

  function xor_item_t item(int unsigned ctx, int unsigned sect, int unsigned word, bit last);
    xor_item_t it;
    it.ctx  = ctx;
    it.sect = sect;
    it.word = word;
    it.last = last;
    it.data = rand_word();
    return it;
  endfunction

  // ---------------------------------------------------------------------------------------
  task t_b2b();
    for (int c = 0; c < NCTX; c++) begin
      acc(c, 1'b1);
      for (int m = 1; m < 4; m++) acc(c);
    end
    check_status("registered");
    // Members alternate between the streams; both run at once on the same contexts.
    for (int m = 0; m < 4; m++) begin
      for (int c = 0; c < NCTX; c++) str[m%2].page(c);
    end
    wait_streams();
    check_status("after the pages");
    readout_all();
  endtask

  task t_hazard();
    int unsigned s = $urandom_range(SECTS - 1);
    int unsigned w0 = $urandom_range(DWORDS - 4);
    acc(0, 1'b1);
    acc(0);
    // Both streams, same words, same cycles
    for (int n = 0; n < 200; n++) begin
      int unsigned w = w0 + $urandom_range(1);
      str[0].q.push_back(item(0, s, w, n == 199));
      str[1].q.push_back(item(0, s, w, n == 199));
    end
    wait_streams();
    check_status("two streams on one word");
    // One stream: the same word back to back, then at distances 2, 3 and 4.
    acc(0);
    for (int n = 0; n < 40; n++) str[0].q.push_back(item(0, s, w0, 1'b0));
    for (int d = 2; d <= 4; d++) begin
      for (int n = 0; n < 10; n++) begin
        for (int j = 0; j < d; j++) str[0].q.push_back(item(0, s, (w0 + j) % DWORDS, 1'b0));
      end
    end
    str[0].q.push_back(item(0, s, w0, 1'b1));
    wait_streams();
    check_status("one stream on one word");
    readout_all();
  endtask

  task t_bp();
    longint unsigned at;
    for (int c = 0; c < NCTX; c++) clear(c, at);
    for (int r = 0; r < 3; r++) begin
      str[0].idle_pct = 30;
      str[1].idle_pct = 30;
      for (int i = 0; i < N_STR; i++) begin
        for (int c = 0; c < NCTX; c++) begin
          int unsigned n = 50 + $urandom_range(150);
          acc(c);
          for (int k = 0; k < n; k++) begin
            str[i].q.push_back(
                item(c, $urandom_range(SECTS - 1), $urandom_range(DWORDS - 1), k == n - 1));
          end
        end
      end
      wait_streams();
      check_status("random words");
      sink.busy_pct = 50;
      readout_all();
    end
    // Accumulates aborted before their first word: cancelled, the contexts poisoned.
    for (int c = 0; c < NCTX; c++) acc(c);
    check_status("registered");
    for (int c = 0; c < NCTX; c++) poison(c, 1'b1);
    repeat (4) @(negedge vif.clk);
    check_status("after the cancels");
    readout_all();
  endtask

  task t_clear();
    longint unsigned at;
    longint unsigned took;
    int unsigned c1 = NCTX - 1;
    acc(0, 1'b1);
    str[0].page(0);
    wait_streams();
    // Clear of an idle context that holds data
    clear(0, at);
    @(negedge vif.clk);
    while (vif.st[0].busy) @(negedge vif.clk);
    took = vif.cycle - at;
    sb.note($sformatf("clear_cycles=%0d context_words=%0d", took, CW));
    if ((took < CLEAR_CYCLES) || (took > CLEAR_CYCLES + SWEEP_START_MAX))
      sb.fail($sformatf(
              "clear took %0d cycles, expected %0d to %0d",
              took,
              CLEAR_CYCLES,
              CLEAR_CYCLES + SWEEP_START_MAX
              ));
    check_status("after the clear");
    readout(0, took);
    // Clear by the first accumulate of a stripe, on a context holding data
    acc(c1, 1'b1);
    str[1].page(c1);
    wait_streams();
    acc(c1, 1'b1);
    str[1].page(c1);
    wait_streams();
    readout(c1, took);
    // Words of context 0 arrive while context c1 is cleared: they wait and land.
    acc(0, 1'b1);
    str[0].page(0);
    fork
      begin
        repeat (20) @(negedge vif.clk);
        acc(c1, 1'b1);
      end
    join
    str[1].page(c1);
    wait_streams();
    check_status("after the clear under traffic");
    readout_all();
  endtask

  task t_poison();
    longint unsigned took;
    longint unsigned at;
    // Reset leaves every context poisoned.
    check_status("after reset");
    readout(0, took);
    // Poison by an uncorrectable member read during the accumulate
    acc(0, 1'b1);
    acc(0);
    str[1].page(0);
    str[0].page(0);
    repeat (40) @(negedge vif.clk);
    poison(0, 1'b0);
    wait_streams();
    check_status("poisoned by a member read");
    readout(0, took);
    // Clear resets the poison; the context reads zero.
    clear(0, at);
    repeat (CLEAR_CYCLES + SWEEP_START_MAX) @(negedge vif.clk);
    check_status("cleared");
    readout(0, took);
    // Poison by an AXI error on an accumulating program's fetch, after its words
    acc(0);
    str[0].page(0);
    wait_streams();
    poison(0, 1'b0);
    check_status("poisoned by a fetch error");
    readout(0, took);
    // Abort: an accumulate that sends part of its words, then a poison with cancel
    acc(NCTX - 1, 1'b1);
    for (int k = 0; k < DWORDS; k++) str[1].q.push_back(item(NCTX - 1, 1, k, 1'b0));
    wait_streams();
    check_status("partly accumulated");
    poison(NCTX - 1, 1'b1);
    repeat (2) @(negedge vif.clk);
    check_status("aborted");
    readout(NCTX - 1, took);
    // The next stripe: a clear by the first accumulate, then clean data.
    acc(NCTX - 1, 1'b1);
    str[0].page(NCTX - 1);
    wait_streams();
    check_status("next stripe");
    readout(NCTX - 1, took);
  endtask

  task t_count();
    longint unsigned at;
    longint unsigned took;
    bit done;
    clear(0, at);
    acc(0);
    acc(0);
    acc(0);
    repeat (2) @(negedge vif.clk);
    check_status("three registered");
    str[0].page(0);
    wait_streams();
    check_status("one done");
    // A read-out waits while the count is non-zero; an accumulate does not.
    done = 1'b0;
    fork
      begin
        readout(0, took);
        done = 1'b1;
      end
      begin
        repeat (30) @(negedge vif.clk);
        if (done || vif.cmd_ready) sb.fail("read-out taken while two accumulates are open");
        str[1].page(0);
        while (!str[1].empty() || vif.sw_valid[1]) @(negedge vif.clk);
        repeat (10) @(negedge vif.clk);
        if (done) sb.fail("read-out finished with one accumulate open");
        str[0].page(0);
        while (!str[0].empty() || vif.sw_valid[0]) @(negedge vif.clk);
      end
    join
    check_status("all done");
    // A cancel counts down; a clear waits for the count too.
    acc(0);
    acc(0);
    fork
      begin
        longint unsigned cat;
        clear(0, cat);
        if (model.cnt[0] != 0) sb.fail("clear taken before the cancels");
      end
      begin
        repeat (20) @(negedge vif.clk);
        if (model.cnt[0] != 2) sb.fail("clear taken with accumulates open");
        poison(0, 1'b1);
        repeat (10) @(negedge vif.clk);
        poison(0, 1'b1);
      end
    join
    repeat (CLEAR_CYCLES + SWEEP_START_MAX) @(negedge vif.clk);
    check_status("after the cancels and the clear");
    readout(0, took);
  endtask

  task t_reset();
    longint unsigned took;
    for (int c = 0; c < NCTX; c++) acc(c, 1'b1);
    for (int c = 0; c < NCTX; c++) begin
      acc(c);
      str[c%2].page(c);
    end
    repeat (CW / 2) @(negedge vif.clk);
    reset_dut();
    check_status("after reset under stream traffic");
    // Reset during a read-out
    acc(0, 1'b1);
    str[0].page(0);
    wait_streams();
    sink.expect_beats = 1'b1;
    begin
      longint unsigned at;
      cmd(idn_pkg::IDN_XOR_READOUT, 0, 1'b0, at);
    end
    repeat (CW / 4) @(negedge vif.clk);
    reset_dut();
    repeat (8) @(negedge vif.clk);
    check_status("after reset under read-out");
    readout(0, took);
    for (int c = 0; c < NCTX; c++) begin
      acc(c, 1'b1);
      str[c%2].page(c);
    end
    wait_streams();
    check_status("after the traffic");
    readout_all();
  endtask

  task t_tput();
    longint unsigned span;
    longint unsigned took;
    acc(0, 1'b1);
    acc(0);
    wait_sweeps();
    str[0].page(0);
    str[0].page(0);
    wait_streams();
    span = str[0].last_cyc - str[0].first_cyc + 1;
    sb.note($sformatf("one_stream words=%0d cycles=%0d stalls=%0d", str[0].sent, span, str[0].stalls
            ));
    if ((str[0].stalls != 0) || (span != 2 * CW))
      sb.fail(
          $sformatf(
          "one stream: %0d words in %0d cycles with %0d stalls", str[0].sent, span, str[0].stalls));
    sink.busy_pct = 0;
    readout(0, took);
    sb.note($sformatf("readout words=%0d cycles_from_command=%0d", CW, took));
    if (took > CW + SWEEP_START_MAX)
      sb.fail($sformatf("read-out took %0d cycles for %0d words", took, CW));
    // The second stream alone, then both together (one word per cycle in total).
    str[1].flush();
    acc(0);
    str[1].page(0);
    wait_streams();
    span = str[1].last_cyc - str[1].first_cyc + 1;
    if ((str[1].stalls != 0) || (span != CW))
      sb.fail($sformatf(
              "stream 1: %0d words in %0d cycles with %0d stalls", str[1].sent, span, str[1].stalls
              ));
    str[0].flush();
    str[1].flush();
    acc(0);
    acc(0);
    str[0].page(0);
    str[1].page(0);
    wait_streams();
    span = ((str[0].last_cyc > str[1].last_cyc) ? str[0].last_cyc : str[1].last_cyc) -
        ((str[0].first_cyc < str[1].first_cyc) ? str[0].first_cyc : str[1].first_cyc) + 1;
    sb.note($sformatf("two_streams words=%0d cycles=%0d", 2 * CW, span));
    if (span > 2 * CW + 8) sb.fail($sformatf("two streams: %0d words in %0d cycles", 2 * CW, span));
    check_status("after the streams");
    readout(0, took);
  endtask

  // A member page with its words in random order; last on the final word sent.
  function void shuffled_page(int unsigned stream, int unsigned ctx);
    xor_item_t its[$];
    for (int s = 0; s < SECTS; s++) begin
      for (int w = 0; w < DWORDS; w++) its.push_back(item(ctx, s, w, 1'b0));
    end
    its.shuffle();
    its[its.size()-1].last = 1'b1;
    foreach (its[i]) str[stream].q.push_back(its[i]);
  endfunction

  task wait_stream(int unsigned i);
    while (!str[i].empty() || vif.sw_valid[i]) @(negedge vif.clk);
  endtask

  task t_random();
    longint unsigned at;
    longint unsigned took;
    str[0].idle_pct = 10;
    str[1].idle_pct = 20;
    sink.busy_pct   = 30;
    for (int c = 0; c < NCTX; c++) clear(c, at);
    for (int n = 0; n < 24; n++) begin
      int unsigned c = $urandom_range(NCTX - 1);
      int unsigned i = $urandom_range(1);
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: begin  // accumulate a member page, words in random order
          acc(c, $urandom_range(7) == 0);
          shuffled_page(i, c);
        end
        4: begin  // a partial accumulate aborted after its words
          acc(c);
          for (int k = 0; k < 1 + $urandom_range(DWORDS); k++) begin
            str[i].q.push_back(item(c, $urandom_range(SECTS - 1), $urandom_range(DWORDS - 1), 1'b0
                               ));
          end
          wait_stream(i);
          poison(c, 1'b1);
        end
        5: poison(c, 1'b0);
        6: clear(c, at);
        default: readout(c, took);
      endcase
    end
    wait_streams();
    check_status("after the random operations");
    readout_all();
  endtask

  // A command presented that the engine must not take for n cycles.
  task automatic expect_held(int unsigned n, string what);
    repeat (n) begin
      @(posedge vif.clk);
      if (vif.cmd_valid && vif.cmd_ready) sb.fail($sformatf("%s: taken too early", what));
    end
  endtask

  task t_outcome();
    longint unsigned took;
    longint unsigned at;
    bit done;
    outc_mode = 1'b1;
    // Two members of a stripe; their last words are in, their outcomes are not.
    acc(0, 1'b1);
    acc(0);
    str[1].page(0);
    str[0].page(0);
    wait_streams();
    check_status("words in, outcomes pending");
    // The read-out waits for both outcomes; the second poisons in the cycle that ends the
    // wait, so the read-out is one poisoned beat.
    done = 1'b0;
    fork
      begin
        readout(0, took);
        done = 1'b1;
      end
    join_none
    expect_held(40, "read-out before the outcomes");
    outcome(0, 1'b0, 1'b0);
    expect_held(40, "read-out before the second outcome");
    outcome(0, 1'b1, 1'b0);
    while (!done) @(negedge vif.clk);
    check_status("poisoned by an outcome");
    // The next stripe: its clear waits for an accumulate whose words are in but whose
    // outcome is not; a clean outcome leaves the data.
    acc(0, 1'b1);
    str[0].page(0);
    wait_streams();
    done = 1'b0;
    fork
      begin
        acc(0, 1'b1);
        done = 1'b1;
      end
    join_none
    expect_held(40, "clear before the outcome");
    outcome(0, 1'b0, 1'b0);
    while (!done) @(negedge vif.clk);
    check_status("cleared after the outcome");
    str[1].page(0);
    wait_streams();
    outcome(0, 1'b0, 1'b0);
    check_status("clean stripe");
    readout(0, took);
    // An accumulate that ends without its last word: the outcome cancels it and poisons.
    acc(NCTX - 1, 1'b1);
    for (int k = 0; k < DWORDS; k++) str[1].q.push_back(item(NCTX - 1, 2, k, 1'b0));
    wait_streams();
    check_status("partly accumulated");
    outcome(NCTX - 1, 1'b1, 1'b1);
    check_status("cancelled by its outcome");
    readout(NCTX - 1, took);
    outc_mode = 1'b0;
  endtask

  task t_s1_cancel();
    longint unsigned took;
    longint unsigned at;
    bit held;
    bit ro_done;
    outc_mode = 1'b1;
    if (NCTX > 1) clear(1, at);
    for (int r = 0; r < 6; r++) begin
      int unsigned nw = 1 + (r % 2);  // words of the failing read: one or two
      // Stripe A: one member whose read ends before its final sector.
      acc(0, 1'b1);
      held = (NCTX > 1) && (r < 4);
      ro_done = 1'b1;
      if (held) begin
        // A read-out of context 1 under back-pressure: its sweep owns the banks, so the
        // stream words wait in the engine's input.
        ro_done = 1'b0;
        sink.busy_pct = 80;
        fork
          begin
            readout(1, took);
            ro_done = 1'b1;
          end
        join_none
        while (!vif.st[1].busy) @(negedge vif.clk);
      end
      for (int k = 0; k < nw; k++) str[1].q.push_back(item(0, r % SECTS, k, 1'b0));
      while (!str[1].empty() || vif.sw_valid[1]) @(negedge vif.clk);
      if (held && !vif.st[1].busy) sb.fail("read-out of context 1 ended before the words came");
      // The read fails: its outcome poisons and cancels; the next stripe's clear at once.
      outcome(0, 1'b1, 1'b1);
      acc(0, 1'b1);
      if (model.poisoned[0]) sb.fail("stripe B poisoned after its clear");
      str[0].page(0);
      while (!ro_done) @(negedge vif.clk);
      sink.busy_pct = 0;
      wait_streams();
      outcome(0, 1'b0, 1'b0);
      check_status($sformatf("round %0d: stripe B in", r));
      readout(0, took);
    end
    outc_mode = 1'b0;
  endtask

  task run();
    if (!$value$plusargs("test=%s", test)) test = name;
    reset_dut();
    case (test)
      "xor_b2b": t_b2b();
      "xor_hazard": t_hazard();
      "xor_bp": t_bp();
      "xor_clear": t_clear();
      "xor_poison": t_poison();
      "xor_count": t_count();
      "xor_reset": t_reset();
      "xor_tput": t_tput();
      "xor_random": t_random();
      "xor_outcome": t_outcome();
      "xor_s1_cancel": t_s1_cancel();
      default: sb.fail($sformatf("unknown test %s", test));
    endcase
    check_status("end of test");
  endtask
endclass
