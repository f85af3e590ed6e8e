// idn_test_cb_random_tmo: the random copyback test (idn_test_cb_random) with die timeouts
// (+tmo_pm, per mille of the draws, default 30, and at least 1 + 3 n / ncmd after n
// commands: a due one waits for an idle die, posting nothing meanwhile; a run that ends its
// commands with fewer than three, or none of a copyback, posts the missing ones after them
// with nothing else outstanding, making the pages they need: post_missing). A timeout is a
// read that never becomes ready, posted as a plain read or (every second one, when a
// destination page on another channel is free) as a copyback's source read, of a programmed
// page on a die with nothing outstanding, one at a time (nothing more is posted until its
// read has reached its channel, so no other read of the die takes the hang): the command
// completes TIMEOUT (a copyback without its program: the destination stays erased), its
// channel is reset (CH_RESET on the error interrupt). From the posting of the hanging
// command until 5,000 cycles after its completion (the window) every command outstanding or
// posted that touches the channel (its die, or a copyback's destination die, on it) may be
// cut by the reset (copyback chapter, Channel reset and timeouts; scheduler chapter): it may
// complete OK, RESET_ABORT or (reads and copybacks) UNCORR, a command of the hung die also
// TIMEOUT, with its result fields and data unchecked, and the pages it writes (an erase:
// its block) are unknown from then on (never read or copied, erased before reuse). Status
// failures and aborts are not combined with timeouts here (a status failure must be consumed
// by the program it was injected for, which a reset may cut). Otherwise as the random
// copyback test: every other completion, host byte and programmed or copied page is
// checked against the reference model; at the end every buffer slot is free. Plusargs:
// +ncmd, +cb_pct, +unc_pm, +bp as the random copyback test, +tmo_pm.
class idn_test_cb_random_tmo extends idn_test_cb_random;
  int unsigned tmo_pm = 30;
  int unsigned n_tmo, n_relax, n_tmo_cb;
  int unsigned n_made;  // erases and programs made after the last command for a timeout
  bit hung_noted;  // note_hung printed the hanging command's times
  idn_cmd hung;
  longint win_end = -1;
  int unsigned hch;

  function new(idn_env env);
    super.new(env);
  endfunction

  function bit win_open();
    if (hung == null) return 0;
    if (hung.done && win_end < 0) win_end = env.evif.ccyc + 5000;
    return !(hung.done && env.evif.ccyc >= win_end);
  endfunction

  function bit touches(idn_cmd c, int unsigned ch);
    return (c.die / DPC == ch) || (c.is_cb() && c.dst_die / DPC == ch);
  endfunction

  // A command that a channel reset may cut: any of its outcomes, nothing of it checked,
  // what it writes unknown.
  function void relax_cmd(idn_cmd c);
    if (c == hung) return;
    n_relax++;
    writes_unknown(c);
    if (c.opc == IDN_OPC_ERASE) begin
      for (int p = 0; p < 2; p++) begin
        if (!c.plane_mask[p]) continue;
        for (int g = 0; g < PAGES; g++) begin
          idn_ref_page r = env.refm.pg(c.die, p, c.block, g);
          for (int i = 0; i < SPP; i++) r.st[i] = idn_ref_page::PG_UNKNOWN;
        end
      end
    end
    allow(c, IDN_ST_OK);
    allow(c, IDN_ST_RESET_ABORT);
    if (c.is_rd() || c.is_cb()) allow(c, IDN_ST_UNCORR);
    if (c.die == hung.die) allow(c, IDN_ST_TIMEOUT);
    c.chk_result  = 0;
    c.chk_cbits   = 0;
    c.chk_retries = 0;
    if (c.is_rd()) foreach (c.exp_chk[j]) c.exp_chk[j] = 0;
    if (c.is_cb()) c.cb_prog = null;
  endfunction

  // The hanging command's read was offered to or taken by its channel (unit probe): only
  // then may other commands reach its die, which could otherwise take the hang first (a
  // plain read passes a copyback's read that waits for its program-order reservation).
  function bit hung_issued();
    foreach (idn_unit_probe::chev[j]) begin
      idn_unit_probe::chev_t e = idn_unit_probe::chev[j];
      if (!(e.what inside {0, 3}) || e.ch != hung.die / DPC || e.ldie != hung.die % DPC) continue;
      if (e.cyc >= hung.submit_cyc && (e.tag0 == hung.tag || e.tag1 == hung.tag)) return 1;
    end
    return 0;
  endfunction

  // Prints, once per hanging command and once its read was offered to its channel, the cycles
  // from its posting to the front end's dispatch of it to the scheduler (first cycle offered,
  // -1 when the probe no longer holds it) and to that offer (unit probe). Draws nothing.
  function void note_hung();
    longint t_disp = -1, t_op = -1;
    if (hung == null || hung_noted) return;
    foreach (idn_unit_probe::chev[j]) begin
      idn_unit_probe::chev_t e = idn_unit_probe::chev[j];
      if (e.cyc < hung.submit_cyc) continue;
      if (t_disp < 0 && e.what == 2 && e.tag0 == hung.tag) t_disp = e.cyc - hung.submit_cyc;
      if (t_op < 0 && e.what inside {0, 3} && e.ch == hung.die / DPC &&
          e.ldie == hung.die % DPC && (e.tag0 == hung.tag || e.tag1 == hung.tag))
        t_op = e.cyc - hung.submit_cyc;
    end
    if (t_op < 0) return;
    hung_noted = 1;
    idn_env_log::info("test", $sformatf(
                      "hanging tag %0d: dispatched to the scheduler after %0d cycles, %s %0d",
                      hung.tag,
                      t_disp,
                      "its read offered to its channel after",
                      t_op
                      ));
  endfunction

  function bit die_idle(int unsigned d);
    foreach (outs[i]) begin
      if (outs[i].done) continue;
      if (outs[i].die == d || (outs[i].is_cb() && outs[i].dst_die == d)) return 0;
    end
    return 1;
  endfunction

  // Posts one hanging read (or copyback) of block k on ring k when a die is idle and has a
  // programmed page in block k; opens the window. A due timeout waits up to 100,000
  // cycles for an idle die, posting nothing meanwhile.
  task hang_one(bit due);
    for (int w = 0; w < 200; w++) begin
      bit ok;
      hang_try(ok);
      if (ok || !due) return;
      env.wait_core(500);
      for (int i = outs.size() - 1; i >= 0; i--)
      if (outs[i].done && outs[i] != hung) outs.delete(i);
    end
  endtask

  task hang_try(output bit ok);
    int unsigned d0 = $urandom_range(NUM_DIES - 1, 0);
    int unsigned b0 = $urandom_range(NBLK - 1, 0);
    ok = 0;
    // Pass 0 takes only a copyback when one is due; pass 1 any.
    for (int k = 0; k < 2 * NUM_DIES * NBLK; k++) begin
      bit pass1 = k >= NUM_DIES * NBLK;
      int unsigned d = (d0 + (k % (NUM_DIES * NBLK)) / NBLK) % NUM_DIES;
      int unsigned b = (b0 + k) % NBLK;
      int unsigned blk = BLK0 + b;
      int unsigned t, t2;
      int g, g2;
      idn_cmd c;
      if (!die_idle(d)) continue;
      g = find_page(d, 2'b01, blk, 1, t);
      if (g < 0) continue;
      c = null;
      if (n_tmo % 2 == 1) begin
        // Every second timeout a copyback's source read, to a die of another channel.
        int unsigned dd = ((d / DPC + 1) % NUM_CH) * DPC + $urandom_range(DPC - 1, 0);
        g2 = find_page(dd, 2'b01, blk, 0, t2);
        if (g2 >= 0 && NUM_CH > 1) c = mk_cb(d, 2'b01, blk, g, '0, t, dd, blk, g2, rnd_t());
      end
      if (c == null && n_tmo % 2 == 1 && !pass1) continue;
      if (c == null) c = mk(IDN_OPC_READ, d, 2'b01, blk, g, '0, t);
      arm_hang(c, b);
      ok = 1;
      return;
    end
  endtask

  // Posts c (a read or a copyback of block index b, on ring b) as the hanging command: its
  // die model's next read never becomes ready; opens the window.
  task arm_hang(idn_cmd c, int unsigned b);
    int unsigned nout = 0;
    foreach (outs[i]) if (!outs[i].done) nout++;
    hung = c;
    hung_noted = 0;
    hch = c.die / DPC;
    win_end = -1;
    foreach (outs[i]) if (!outs[i].done && touches(outs[i], hch)) relax_cmd(outs[i]);
    env.refm.die[c.die].hang_read = 1;
    env.fw.submit(c, b);
    if (c.is_cb()) begin
      env.refm.cb_cancel(c, IDN_ST_TIMEOUT);
      n_tmo_cb++;
    end else begin
      c.exp_status  = IDN_ST_TIMEOUT;
      c.chk_result  = 0;
      c.chk_cbits   = 0;
      c.chk_retries = 0;
      foreach (c.exp_chk[j]) c.exp_chk[j] = 0;
    end
    outs.push_back(c);
    n_tmo++;
    idn_env_log::info(
        "test", $sformatf(
        "die timeout injected after %0d commands (%0d outstanding): %s", n_done, nout, c.str()));
  endtask

  // A page of die d, block index b on plane 0 in state want (0 erased, 1 programmed at one t),
  // made so when there is none, with nothing outstanding: an erased page by an erase of the
  // block, a programmed page by a program of an erased one (plane 0, random t), each on ring
  // b and waited for. Returns the page, -1 when it could not be made (an error).
  task make_page(int unsigned d, int unsigned b, int want, output int g, output int unsigned t);
    int unsigned blk = BLK0 + b;
    g = find_page(d, 2'b01, blk, want, t);
    if (g >= 0) return;
    if (want == 0 || find_page(d, 2'b01, blk, 0, t) < 0) begin
      idn_cmd e = mk(IDN_OPC_ERASE, d, CFG.PLANES > 1 ? 2'b11 : 2'b01, blk, 0);
      do_cmd(e, b);
      n_made++;
      for (int gg = 0; gg < PAGES; gg++)
      if (flipped.exists(idn_ref_model::key(d, 0, blk, gg)))
        flipped.delete(idn_ref_model::key(d, 0, blk, gg));
    end
    if (want == 1) begin
      int ge = find_page(d, 2'b01, blk, 0, t);
      if (ge >= 0) begin
        idn_cmd p = mk(IDN_OPC_PROGRAM, d, 2'b01, blk, ge, '0, rnd_t());
        do_cmd(p, b);
        n_made++;
      end
    end
    g = find_page(d, 2'b01, blk, want, t);
    if (g < 0)
      idn_env_log::err("test", $sformatf(
                       "die %0d block %0d: no %s page after making one",
                       d,
                       blk,
                       want == 1 ? "programmed" : "erased"
                       ));
  endtask

  // After the last command, with nothing outstanding: the timeouts the run still lacks (fewer
  // than three, or none of a copyback; the copyback first) are posted one at a time, each
  // once the previous window closed, and waited for. The source is the first die and block
  // index in order with a programmed page on plane 0 (and, for a copyback, an erased page
  // of the same block index on the die of the same index on the next channel); when no pair
  // has them, die 0 and block index 0 (and the die of index 0 on channel 1) get them by an
  // erase and a program (make_page). Runs only in a run that would otherwise fail the
  // check, so no other run's trajectory changes.
  task post_missing();
    while (n_tmo < 3 || n_tmo_cb == 0) begin
      bit cb = n_tmo_cb == 0;
      int sd = -1, sb = 0, dd = 0, g = -1, g2 = -1;
      int unsigned t, t2;
      idn_cmd c;
      while (win_open()) env.wait_core(500);
      for (int i = outs.size() - 1; i >= 0; i--) if (outs[i].done) outs.delete(i);
      for (int k = 0; k < NUM_DIES * NBLK && sd < 0; k++) begin
        int unsigned d = k / NBLK, b = k % NBLK;
        int unsigned e = ((d / DPC + 1) % NUM_CH) * DPC + d % DPC;
        if (!die_idle(d) || (cb && !die_idle(e))) continue;
        g = find_page(d, 2'b01, BLK0 + b, 1, t);
        if (g < 0) continue;
        if (cb) begin
          g2 = find_page(e, 2'b01, BLK0 + b, 0, t2);
          if (g2 < 0) continue;
        end
        sd = d;
        sb = b;
        dd = e;
      end
      if (sd < 0) begin
        sd = 0;
        sb = 0;
        dd = DPC;
        make_page(sd, sb, 1, g, t);
        if (cb) make_page(dd, sb, 0, g2, t2);
        if (g < 0 || (cb && g2 < 0)) begin
          idn_env_log::err("test", "the missing die timeouts could not be posted");
          return;
        end
      end
      if (cb) c = mk_cb(sd, 2'b01, BLK0 + sb, g, '0, t, dd, BLK0 + sb, g2, rnd_t());
      else c = mk(IDN_OPC_READ, sd, 2'b01, BLK0 + sb, g, '0, t);
      arm_hang(c, sb);
      wait_done(c);
      note_hung();
    end
  endtask

  task body();
    int unsigned ncmd = 120, n = 0;
    void'($value$plusargs("ncmd=%d", ncmd));
    n_target = ncmd;
    void'($value$plusargs("cb_pct=%d", cb_pct));
    void'($value$plusargs("unc_pm=%d", unc_pm));
    void'($value$plusargs("tmo_pm=%d", tmo_pm));
    env.sb.expect_err_irq = 1000;  // CH_RESET after each timeout
    env.regs.write(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_RST), 1200);
    env.regs.write(idn_reg_model::TMO0 + 16'(4 * IDN_TMO_READ), 20000);
    env.sync_ctl();
    retry_setup();
    fast_nand();
    for (int d = 0; d < NUM_DIES; d++)
      for (int b = 0; b < NBLK; b++) begin
        idn_cmd p = mk(IDN_OPC_PROGRAM, d, planes2, BLK0 + b, 0, '0, rnd_t());
        env.fw.submit(p, b, -1, 0);
        outs.push_back(p);
      end
    for (int r = 0; r < 4; r++) env.fw.doorbell(r);
    for (int tries = 0; n < ncmd && tries < 50 * ncmd; tries++) begin
      int unsigned nb = $urandom_range(4, 1);
      bit used[4] = '{0, 0, 0, 0};
      // One timeout at a time, drawn, or due when fewer than 1 + 3 n / ncmd were injected (a
      // due one waits for an idle die).
      if (!win_open() && (draw(tmo_pm) || n_tmo < 1 + 3 * n / ncmd)) begin
        hang_one(n_tmo < 1 + 3 * n / ncmd);
      end
      // Nothing posted while the hanging command's read has not reached its channel.
      while (hung != null && !hung.done && !hung_issued()) env.wait_core(100);
      note_hung();
      for (int k = 0; k < nb; k++) begin
        int unsigned b = $urandom_range(NBLK - 1, 0);
        bit ok;
        idn_cmd c;
        one(b, ok, c);
        if (ok) begin
          if (win_open() && touches(c, hch)) relax_cmd(c);
          used[b] = 1;
          n++;
          n_done = n;
        end
      end
      for (int r = 0; r < 4; r++) if (used[r]) env.fw.doorbell(r);
      if ($urandom_range(3, 0) == 0) env.wait_core($urandom_range(3000, 100));
      for (int i = outs.size() - 1; i >= 0; i--)
      if (outs[i].done && outs[i] != hung) outs.delete(i);
    end
    if (n_tmo < 3 || n_tmo_cb == 0) begin
      idn_env_log::info("test", $sformatf(
                        "after the last command: %0d die timeouts (%0d copybacks), window %s",
                        n_tmo,
                        n_tmo_cb,
                        win_open() ? "open" : "closed"
                        ));
      env.fw.wait_idle(10_000_000);
      post_missing();
      idn_env_log::info("test", $sformatf(
                        "after the posted timeouts: %0d die timeouts (%0d copybacks), %0d %s",
                        n_tmo,
                        n_tmo_cb,
                        n_made,
                        "erases and programs made for them"
                        ));
    end
    env.fw.wait_idle(10_000_000);
    idn_env_log::info("test", $sformatf(
                      "%0d programs, %0d reads, %0d copybacks, %0d erases; %0d die timeouts %s",
                      n_kind[0],
                      n_kind[1],
                      n_kind[2],
                      n_kind[3],
                      n_tmo,
                      $sformatf(
                          "(%0d copybacks), %0d commands relaxed by a reset; %0d %s",
                          n_tmo_cb,
                          n_relax,
                          env.sb.n_cb,
                          "copybacks checked"
                      )
                      ));
    if (n_kind[2] == 0) idn_env_log::err("test", "no copyback posted");
    if (n_tmo < 3 || n_tmo_cb == 0)
      idn_env_log::err(
          "test", $sformatf(
          "%0d die timeouts injected (%0d copybacks): at least 3 and one copyback", n_tmo, n_tmo_cb
          ));
    chk_free("at the end");
  endtask
endclass
