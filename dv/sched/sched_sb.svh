// sched_sb: scoreboard of the scheduler test. Holds the command of every busy tag and checks
// every operation the scheduler issues against the specification: same-block command order,
// two-plane merge fields, reservation before dispatch, program data ready, retry exclusivity
// and suspend permission; counts what happened for the end-of-test checks. A copyback is
// one tag with two entries: its read entry (source die, the fields of cmd) and its program
// entry (destination die, the dst_* fields); every order and state check sees them as a read
// and a program of their dies (hcmd), except that the program entry never waits for its own
// read entry, and it adds the copyback's checks: its chain reserved once, program class, in
// command order with the programs of both its dies; the program only after an ok outcome
// and the re-encode's prog_ready, on the same chain; no merge; no chain release. A
// copyback's grant is in command order with the programs of both its dies, except that a
// program that is no copyback may be granted before an older copyback of its die.
class sched_sb;
  typedef struct {
    bit                  busy;          // accepted, final outcome not yet seen
    idn_pkg::idn_cmd_t   cmd;
    longint              order;
    bit                  issued;        // on the channel now
    bit                  op_done;       // its operation finished (orders later commands)
    bit                  aborted;
    bit                  expect_cut;
    bit                  fetched;
    idn_pkg::idn_slot_t  fetch_head;
    bit                  prog_ready;
    bit                  in_retry;
    int                  rt_left;
    bit                  rt_final;      // done request sent
    idn_pkg::idn_smask_t rt_mask;
    int                  rt_idx;
    int                  reissues;
    bit                  def_issued;    // default read level restore issued
    bit                  rt_queued;     // retry request accepted, none of its operations issued
    bit                  rd_head_v;     // a read (or retry re-read) of the tag was issued
    int                  rd_head;       // ... on this chain
    longint              acc_t;         // time of acceptance
    int                  acc_pg;        // program reservations granted before acceptance
    bit                  waited;        // its first issue was counted in the wait statistics
    bit                  landed;        // the data output of its read ran: sectors in the slots
    bit                  rt_landed;     // ... of its current retry attempt
    bit                  land_pend;     // data output ran, the read's OP_DONE not yet seen
    bit                  rst_end;       // ended by a channel reset after its data output
    bit                  lvl_set;       // a SET_FEAT of a retry level of the tag was issued
    int                  n_setf;        // SET_FEAT operations of the tag issued
    longint              setf_t;        // time of the last one
    bit                  cb;            // copyback: read entry above, program entry below
    bit                  p_issued;      // copyback program entry on the channel now
    bit                  p_op_done;     // ... ended (OP_DONE, TIMEOUT or CUT)
    bit                  p_expect_cut;  // ... to be cut (discard, re-encode error, reset)
    bit                  r_cut;         // copyback read entry cut (aborted while queued)
    bit                  cb_head_v;     // copyback chain known (first issue of its read)
    int                  cb_head;       // ... its head slot
    bit                  cb_out;        // copyback outcome taken on cb_i
    bit                  cb_ok;         // ... ok
    bit                  cb_disc;       // discard fetch seen
    bit                  rt_rd_iss;     // a re-read of the current retry attempt was issued
    longint              rt_acc_t;      // time the port took the current attempt's request
    int                  n_ops;         // operations of the tag issued (any kind)
  } tag_t;

  typedef struct {
    bit valid;
    int cnt;
    bit prog;
    int user;
    int seq;    // program-class grants before this one
  } res_t;

  // A program-class grant whose owner is known: command order, grant order and dies.
  typedef struct {
    longint order;
    int     seq;
    int     d0;
    int     d1;
    int     tag;
    bit     cb;
  } grant_t;

  string name;
  sched_cfg cfg;
  tag_t tags[CFG.NUM_TAGS];
  grant_t glog[$];
  res_t res[1 << idn_pkg::IDN_SLOT_W];
  longint level[NUM_DIES];  // feature value of the read level, -1 default
  bit chan_rst[CFG.NUM_CH];  // the channel is in reset (set by its model before issue)
  longint order_cnt;
  idn_pkg::idn_ctl_t ctl;
  // counters
  int n_accept, n_done, n_merged_rd, n_merged_pg, n_susp, n_resume, n_cut, n_reissue;
  int n_retry_rd, n_cache, n_tmo, n_abort, n_ev_in, n_ev_out, n_rst_done;
  // wait statistics: longest acceptance-to-first-issue wait of a program and of a read, in
  // cycles, with its tag and the program reservations granted meanwhile
  int n_pg_res, max_wait[2], max_wait_tag[2], max_wait_pg[2];
  int n_res;  // reservations granted (both classes)
  int n_land_cut;  // reads whose data output ran and whose channel reset before OP_DONE
  // operations issued per die: reads, and others that are not SUSPEND or RESUME
  int n_rd_iss[NUM_DIES], n_nr_iss[NUM_DIES];
  // programs issued in a row with cache set per die (a cache chain), cleared by any other
  // operation of the die but SUSPEND and RESUME
  int n_pg_cache_run[NUM_DIES];
  // copybacks: accepted, outcomes (ok), programs issued, discard fetches, both entries cut
  // while queued, read re-issues after a channel reset, re-reads and their re-issues, reads
  // timed out, programs cut by a channel reset, programs of aborted copybacks issued
  int n_cb, n_cb_out, n_cb_ok, n_cb_prog, n_cb_disc, n_cb_qcut, n_cb_reiss, n_cb_rt;
  int n_cb_rt_reiss, n_cb_rdtmo, n_cb_pcut, n_cb_ab_prog, n_cb_land_cut;

  function new(sched_cfg c);
    cfg  = c;
    name = c.name;
    reset();
    n_accept = 0;
    n_done = 0;
    n_merged_rd = 0;
    n_merged_pg = 0;
    n_susp = 0;
    n_resume = 0;
    n_cut = 0;
    n_reissue = 0;
    n_retry_rd = 0;
    n_cache = 0;
    n_tmo = 0;
    n_abort = 0;
    n_rst_done = 0;
    n_pg_res = 0;
    n_res = 0;
    max_wait = '{0, 0};
    max_wait_tag = '{0, 0};
    max_wait_pg = '{0, 0};
    n_land_cut = 0;
    n_cb = 0;
    n_cb_out = 0;
    n_cb_ok = 0;
    n_cb_prog = 0;
    n_cb_disc = 0;
    n_cb_qcut = 0;
    n_cb_reiss = 0;
    n_cb_rt = 0;
    n_cb_rt_reiss = 0;
    n_cb_rdtmo = 0;
    n_cb_pcut = 0;
    n_cb_ab_prog = 0;
    n_cb_land_cut = 0;
  endfunction

  function void reset();
    foreach (tags[i]) tags[i] = '{default: 0};
    foreach (res[i]) res[i] = '{valid: 0, cnt: 0, prog: 0, user: -1, seq: 0};
    glog.delete();
    foreach (level[i]) level[i] = -1;
    foreach (chan_rst[i]) chan_rst[i] = 0;
    order_cnt = 0;
    n_ev_in   = 0;
    n_ev_out  = 0;
  endfunction

  function void tr(string s);
    if (cfg.trace) $display("trace %0d: %s", $time / 2, s);
  endfunction

  function void fail(string s);
    $display("IDN-TEST FAIL %s %s (time %0t)", name, s, $time);
    $fatal(1, "scheduler test failed");
  endfunction

  function int cnt1(idn_pkg::idn_smask_t m);
    return $countones(m);
  endfunction

  function bit conflict(idn_pkg::idn_cmd_t a, idn_pkg::idn_cmd_t b);
    if (a.die != b.die) return 0;
    if (idn_sched_pkg::sch_is_barrier(a.kind) || idn_sched_pkg::sch_is_barrier(b.kind)) return 1;
    return (a.block == b.block) && ((a.plane_mask & b.plane_mask) != 0);
  endfunction

  // The command of one entry of a tag: h = 0 the command (a copyback's read entry), h = 1 a
  // copyback's program entry.
  function idn_pkg::idn_cmd_t hcmd(int tg, int h);
    idn_pkg::idn_cmd_t c = tags[tg].cmd;
    if (!tags[tg].cb) return c;
    if (h == 0) begin
      c.kind = idn_pkg::IDN_NOP_READ;
    end else begin
      c.kind  = idn_pkg::IDN_NOP_PROGRAM;
      c.die   = c.dst_die;
      c.block = c.dst_block;
      c.page  = c.dst_page;
      c.t     = c.dst_t;
    end
    return c;
  endfunction

  function bit hdone(int tg, int h);
    return (h == 0) ? tags[tg].op_done : tags[tg].p_op_done;
  endfunction

  function bit hissued(int tg, int h);
    return (h == 0) ? tags[tg].issued : tags[tg].p_issued;
  endfunction

  // The owner of program-class grant head is known (a program's fetch, a copyback's read):
  // the grants of two owners that share a die follow their command order, except that a
  // program that is no copyback may be granted before an older copyback of its die (die
  // scheduler chapter, Reservations: a copyback that heads a die's program order and cannot
  // be granted yet does not hold the die's other programs; same-block order is checked at
  // the issue).
  function void learn_grant(int tg, int head, int d0, int d1);
    grant_t g;
    if (!cfg.cb_on()) return;
    g = '{
        order: tags[tg].order,
        seq: res[head].seq,
        d0: d0,
        d1: d1,
        tag: tg,
        cb: tags[tg].cb
    };
    foreach (glog[i]) begin
      grant_t e = glog[i];
      bit ovt = (g.order < e.order) ? (!e.cb && g.cb) : (!g.cb && e.cb);
      if ((d0 == e.d0 || d0 == e.d1 || d1 == e.d0 || d1 == e.d1) &&
          ((g.order < e.order) != (g.seq < e.seq)) && !ovt)
        fail($sformatf(
             "program-class grants out of command order: tag %0d (grant %0d) and tag %0d (%0d)",
             tg,
             g.seq,
             e.tag,
             e.seq
             ));
    end
    glog.push_back(g);
  endfunction

  function void accept(idn_pkg::idn_cmd_t c);
    if (tags[c.tag].busy) fail($sformatf("tag %0d reused while busy", c.tag));
    tags[c.tag]        = '{default: 0};
    tags[c.tag].busy   = 1;
    tags[c.tag].cmd    = c;
    tags[c.tag].order  = order_cnt++;
    tags[c.tag].acc_t  = $time;
    tags[c.tag].acc_pg = n_pg_res;
    tags[c.tag].cb     = (c.kind == idn_pkg::IDN_NOP_COPYBACK);
    tr($sformatf(
       "cmd tag %0d kind %0d die %0d pm %b blk %0d pg %0d mask %h dst %0d/%0d/%0d",
       c.tag,
       c.kind,
       c.die,
       c.plane_mask,
       c.block,
       c.page,
       c.sect_mask,
       c.dst_die,
       c.dst_block,
       c.dst_page
       ));
    if (tags[c.tag].cb) n_cb++;
    n_accept++;
  endfunction

  function void reservation(int head, int cnt, bit prog);
    res[head] = '{valid: 1, cnt: cnt, prog: prog, user: -1, seq: n_pg_res};
    tr($sformatf("grant head %0d count %0d prog %0d", head, cnt, prog));
    if (prog) n_pg_res++;
    n_res++;
  endfunction

  function void fetch(idn_pkg::idn_prog_fetch_t f);
    tag_t t = tags[f.tag];
    tr($sformatf(
       "fetch tag %0d head %0d reenc %0d discard %0d", f.tag, f.head_slot, f.reenc, f.discard));
    if (t.busy && t.cb) begin
      cb_fetch(f);
      return;
    end
    if (cfg.cb_on() && (f.reenc || f.discard))
      fail($sformatf("fetch of program tag %0d with re-encode or discard", f.tag));
    if (!t.busy || (t.cmd.kind != idn_pkg::IDN_NOP_PROGRAM))
      fail($sformatf("fetch for tag %0d", f.tag));
    if (f.sect_mask != t.cmd.sect_mask || f.die != t.cmd.die || f.block != t.cmd.block ||
        f.page != t.cmd.page)
      fail($sformatf("fetch fields of tag %0d", f.tag));
    if (!res[f.head_slot].valid || !res[f.head_slot].prog || res[f.head_slot].cnt != cnt1(
            f.sect_mask
        ))
      fail($sformatf("fetch of tag %0d without a matching program reservation", f.tag));
    res[f.head_slot].user = f.tag;
    tags[f.tag].fetched    = 1;
    tags[f.tag].fetch_head = f.head_slot;
    learn_grant(f.tag, f.head_slot, t.cmd.die, t.cmd.die);
  endfunction

  // The program entry's fetch of a copyback: once, after the outcome, re-encode (discard
  // exactly when the outcome was not ok), destination fields, the copyback's own chain.
  function void cb_fetch(idn_pkg::idn_prog_fetch_t f);
    tag_t t = tags[f.tag];
    if (!t.cb_out || t.fetched)
      fail($sformatf("copyback fetch of tag %0d before its outcome or twice", f.tag));
    if (!f.reenc || f.discard != !t.cb_ok || f.raw)
      fail($sformatf(
           "copyback fetch of tag %0d: reenc %0d discard %0d after outcome ok %0d",
           f.tag,
           f.reenc,
           f.discard,
           t.cb_ok
           ));
    if (f.die != t.cmd.dst_die || f.block != t.cmd.dst_block || f.page != t.cmd.dst_page ||
        f.t != t.cmd.dst_t || f.sect_mask != t.cmd.sect_mask)
      fail($sformatf("copyback fetch fields of tag %0d", f.tag));
    if (!t.cb_head_v || f.head_slot != t.cb_head)
      fail($sformatf(
           "copyback fetch of tag %0d on chain %0d, its read's chain %0d",
           f.tag,
           f.head_slot,
           t.cb_head
           ));
    tags[f.tag].fetched    = 1;
    tags[f.tag].fetch_head = f.head_slot;
    tags[f.tag].cb_disc    = f.discard;
    if (f.discard) n_cb_disc++;
  endfunction

  // The outcome of a copyback taken on cb_i: once, after its read was issued (the grant),
  // with its program entry still waiting for it (CB_WAIT).
  function void cb_outcome(int tg, bit ok);
    tag_t t = tags[tg];
    tr($sformatf("outcome tag %0d ok %0d", tg, ok));
    if (!t.busy || !t.cb) fail($sformatf("copyback outcome for tag %0d that is no copyback", tg));
    if (t.cb_out || !t.cb_head_v || t.r_cut || t.p_op_done || t.fetched)
      fail($sformatf("copyback outcome of tag %0d not in CB_WAIT", tg));
    tags[tg].cb_out = 1;
    tags[tg].cb_ok  = ok;
    n_cb_out++;
    if (ok) n_cb_ok++;
  endfunction

  function void check_res(int head, int cnt, int tag);
    if (!res[head].valid || res[head].prog || res[head].cnt != cnt)
      fail($sformatf("read of tag %0d without a matching reservation (head %0d)", tag, head));
    if (res[head].user != -1 && res[head].user != -2 && res[head].user != tag)
      fail($sformatf("reservation %0d used by tags %0d and %0d", head, res[head].user, tag));
    res[head].user = tag;
  endfunction

  // Every operation accepted by a channel.
  function void issue(int ch, idn_pkg::idn_op_t op);
    int die = ch * CFG.DIES_PER_CH + op.ldie;
    int t0 = op.tag[0];
    int t1 = op.tag[1];
    bit merged = (t0 != t1);
    // A copyback's program entry (its read entry and re-reads are reads of its tag).
    bit cbp = tags[t0].cb && (op.kind == idn_pkg::IDN_NOP_PROGRAM);
    tr($sformatf(
       "op ch %0d ldie %0d kind %0d tags %0d/%0d blk %0d pg %0d head %0d retry %0d cache %0d",
       ch,
       op.ldie,
       op.kind,
       t0,
       t1,
       op.block,
       op.page,
       op.head_slot,
       op.retry,
       op.cache
       ));
    if (op.kind == idn_pkg::IDN_NOP_READ) n_rd_iss[die]++;
    else if (op.kind != idn_pkg::IDN_NOP_SUSPEND && op.kind != idn_pkg::IDN_NOP_RESUME)
      n_nr_iss[die]++;
    if (op.kind == idn_pkg::IDN_NOP_PROGRAM && op.cache) n_pg_cache_run[die]++;
    else if (op.kind != idn_pkg::IDN_NOP_SUSPEND && op.kind != idn_pkg::IDN_NOP_RESUME)
      n_pg_cache_run[die] = 0;
    if (op.kind == idn_pkg::IDN_NOP_SUSPEND || op.kind == idn_pkg::IDN_NOP_RESUME) begin
      if (!(ctl.susp_en && ctl.opt[idn_pkg::IDN_OPT_SUSPEND].en &&
            ctl.opt[idn_pkg::IDN_OPT_RESUME].en))
        fail("suspend or resume issued while not enabled");
      if (op.kind == idn_pkg::IDN_NOP_SUSPEND) n_susp++;
      else n_resume++;
      return;
    end
    tags[t0].n_ops++;
    if (merged) tags[t1].n_ops++;
    if (op.kind == idn_pkg::IDN_NOP_SET_FEAT) begin
      tags[t0].n_setf++;
      tags[t0].setf_t = $time;
    end
    if (!cbp && tags[t0].busy && tags[t0].in_retry && tags[t0].op_done) begin
      // Retry sequence operation.
      tags[t0].rt_queued = 0;
      if (op.kind == idn_pkg::IDN_NOP_SET_FEAT) begin
        if (op.feat_addr != ctl.opt[idn_pkg::IDN_OPT_RETRY_FADDR].code)
          fail("retry set features to the wrong feature address");
        if (op.feat_data == ctl.retry_default) begin
          if (!tags[t0].rt_final) fail("default read level restored before done");
          tags[t0].def_issued = 1;
          level[die] = -1;
        end else if (op.feat_data != ctl.retry_tab[tags[t0].rt_idx]) begin
          fail($sformatf("retry table entry of tag %0d", t0));
        end else begin
          level[die] = op.feat_data;
          tags[t0].lvl_set = 1;
        end
      end else if (op.kind == idn_pkg::IDN_NOP_READ) begin
        // A re-read accepted while its channel is in reset (it was in the output register at
        // the timeout) runs at the default level: a known limit of the specification. With
        // the retry feature address disabled the re-read runs at the default level.
        if (!op.retry || op.sect_mask != tags[t0].rt_mask ||
            (level[die] != longint'(ctl.retry_tab[tags[t0].rt_idx]) &&
             !(chan_rst[ch] && level[die] == -1) &&
             !(!ctl.opt[idn_pkg::IDN_OPT_RETRY_FADDR].en && level[die] == -1)))
          fail($sformatf("retry read of tag %0d at the wrong read level", t0));
        // A re-read whose data output ran is never issued again: its slots may be free.
        if (tags[t0].rt_landed)
          fail($sformatf("retry re-read of tag %0d issued again after its sectors landed", t0));
        if (tags[t0].cb) begin
          // A copyback's re-read: every selected sector, on its own chain, no reservation.
          if (merged || op.sect_mask != tags[t0].cmd.sect_mask || !tags[t0].cb_head_v ||
              op.head_slot != tags[t0].cb_head || die != tags[t0].cmd.die)
            fail($sformatf(
                 "copyback re-read of tag %0d: mask %h head %0d (chain %0d)",
                 t0,
                 op.sect_mask,
                 op.head_slot,
                 tags[t0].cb_head
                 ));
          if (tags[t0].rt_rd_iss) n_cb_rt_reiss++;
          tags[t0].rt_rd_iss = 1;
          n_cb_rt++;
        end else begin
          check_res(op.head_slot, cnt1(op.sect_mask), t0);
          tags[t0].rt_rd_iss = 1;
        end
        tags[t0].rd_head_v = 1;
        tags[t0].rd_head   = op.head_slot;
        n_retry_rd++;
      end else begin
        fail($sformatf("operation kind %0d inside a retry sequence", op.kind));
      end
      return;
    end
    // Retry sequences are exclusive: other operations see the default read level only.
    if (level[die] != -1)
      fail($sformatf("tag %0d issued on die %0d inside a retry sequence", t0, die));
    if (merged && (tags[t0].cb || tags[t1].cb))
      fail($sformatf("copyback entry merged (tags %0d and %0d)", t0, t1));
    for (int k = 0; k < (merged ? 2 : 1); k++) begin
      int                tg = op.tag[k];
      tag_t              t = tags[tg];
      int                h = (t.cb && op.kind == idn_pkg::IDN_NOP_PROGRAM) ? 1 : 0;
      idn_pkg::idn_cmd_t hc = hcmd(tg, h);
      // A read whose data output ran is never issued again: the DMA frees the slots of the
      // sectors it delivers, so they may already belong to another chain.
      if (op.kind == idn_pkg::IDN_NOP_READ && t.landed)
        fail($sformatf("read of tag %0d issued again after its sectors landed", tg));
      if (!t.busy || hdone(tg, h)) fail($sformatf("operation for tag %0d that is not waiting", tg));
      if (hissued(tg, h)) fail($sformatf("tag %0d issued twice", tg));
      if (hc.kind != op.kind || hc.die != die || hc.block != op.block || hc.page != op.page ||
          hc.t != op.t || hc.raw != op.raw)
        fail($sformatf("operation fields of tag %0d", tg));
      if (merged && (hc.plane_mask != (2'b01 << k)))
        fail($sformatf("merged operation: tag %0d not on plane %0d", tg, k));
      // Same-block order: every older conflicting entry must have finished. An older
      // command aborted while queued is removed from the order (its CUT may come later); if
      // it is issued after all, no younger conflicting command may have gone before it. The
      // two entries of one copyback are not ordered by the CAM.
      foreach (tags[u]) begin
        if (u == tg || !tags[u].busy) continue;
        for (int hu = 0; hu < (tags[u].cb ? 2 : 1); hu++) begin
          idn_pkg::idn_cmd_t uc = hcmd(u, hu);
          if (!hdone(
                  u, hu
              ) && tags[u].order < t.order && conflict(
                  uc, hc
              ) && !(merged && u == op.tag[1-k]) && !(tags[u].aborted && !hissued(
                  u, hu
              )))
            fail($sformatf("tag %0d issued before older tag %0d to the same block", tg, u));
          if (t.aborted && hissued(u, hu) && tags[u].order > t.order && conflict(uc, hc))
            fail($sformatf("aborted tag %0d issued after younger tag %0d to the same block", tg, u
                 ));
        end
      end
      if (h == 1) begin
        if (!t.cb_out || !t.cb_ok || !t.fetched || t.cb_disc || !t.prog_ready)
          fail($sformatf("copyback program of tag %0d issued before its outcome and data", tg));
        tags[tg].p_issued = 1;
        n_cb_prog++;
        if (t.aborted) n_cb_ab_prog++;
      end else begin
        if (op.kind == idn_pkg::IDN_NOP_PROGRAM && (!t.fetched || !t.prog_ready))
          fail($sformatf("program of tag %0d issued before its data was ready", tg));
        tags[tg].issued = 1;
      end
      if (!t.waited && !t.cb &&
          (op.kind == idn_pkg::IDN_NOP_PROGRAM || op.kind == idn_pkg::IDN_NOP_READ)) begin
        int k2 = (op.kind == idn_pkg::IDN_NOP_PROGRAM) ? 0 : 1;
        int w = int'(($time - t.acc_t) / 2);  // the bench clock period is 2 time units
        tags[tg].waited = 1;
        if (w > max_wait[k2]) begin
          max_wait[k2]     = w;
          max_wait_tag[k2] = tg;
          max_wait_pg[k2]  = n_pg_res - t.acc_pg;
        end
      end
    end
    if (merged) begin
      if (op.plane_mask != 2'b11) fail("merged operation plane mask");
      if (op.sect_mask != (tags[t0].cmd.sect_mask | tags[t1].cmd.sect_mask))
        fail("merged operation sector mask");
      if (op.kind == idn_pkg::IDN_NOP_READ) n_merged_rd++;
      else if (op.kind == idn_pkg::IDN_NOP_PROGRAM) n_merged_pg++;
      else fail("merged operation of a kind that does not merge");
    end else begin
      if (op.plane_mask != tags[t0].cmd.plane_mask || op.sect_mask != tags[t0].cmd.sect_mask)
        fail($sformatf("plane or sector mask of tag %0d", t0));
    end
    if (op.kind == idn_pkg::IDN_NOP_READ && tags[t0].cb) begin
      // A copyback read: its chain is one program-class reservation of its sector count,
      // used by no other tag; a read issued again (after a channel reset) keeps it.
      if (op.retry) fail($sformatf("copyback read of tag %0d marked retry", t0));
      if (!tags[t0].cb_head_v) begin
        int h0 = op.head_slot;
        if (!res[h0].valid || !res[h0].prog || res[h0].cnt != cnt1(
                op.sect_mask
            ) || res[h0].user != -1)
          fail($sformatf(
               "copyback read of tag %0d without its own program-class chain (%0d)", t0, h0));
        res[h0].user       = t0;
        tags[t0].cb_head_v = 1;
        tags[t0].cb_head   = h0;
        // A copyback is a program of both its dies for the grant order.
        learn_grant(t0, h0, tags[t0].cmd.die, tags[t0].cmd.dst_die);
      end else if (op.head_slot != tags[t0].cb_head) begin
        fail($sformatf("copyback read of tag %0d issued again on another chain", t0));
      end
      tags[t0].rd_head_v = 1;
      tags[t0].rd_head   = op.head_slot;
    end else if (op.kind == idn_pkg::IDN_NOP_READ) begin
      check_res(op.head_slot, cnt1(op.sect_mask), t0);
      if (merged) res[op.head_slot].user = -2;  // shared by the pair
      for (int k = 0; k < (merged ? 2 : 1); k++) begin
        tags[op.tag[k]].rd_head_v = 1;
        tags[op.tag[k]].rd_head   = op.head_slot;
      end
    end
    if (op.kind == idn_pkg::IDN_NOP_PROGRAM) begin
      if (op.head_slot != tags[t0].fetch_head) fail("program head slot");
      if (cbp && op.head_slot != tags[t0].cb_head) fail("copyback program not on its chain");
      if (merged && op.head_slot_p1 != tags[t1].fetch_head)
        fail("merged program plane 1 head slot");
    end
    if (op.cache) n_cache++;
  endfunction

  // Events as the channel emits them (the scheduler sees them at the same time).
  function void chan_event(int ch, idn_pkg::idn_op_ev_t ev, idn_pkg::idn_op_t op);
    n_ev_in++;
    tr($sformatf(
       "event ch %0d ldie %0d ev %0d kind %0d tags %0d/%0d",
       ch,
       ev.ldie,
       ev.ev,
       ev.kind,
       ev.tag[0],
       ev.tag[1]
       ));
    if (ev.ev == idn_pkg::IDN_EV_OP_DONE || ev.ev == idn_pkg::IDN_EV_TIMEOUT) begin
      for (int k = 0; k < 2; k++) begin
        int tg = ev.tag[k];
        if (op.kind == idn_pkg::IDN_NOP_SUSPEND || op.kind == idn_pkg::IDN_NOP_RESUME) continue;
        if (tags[tg].cb && op.kind == idn_pkg::IDN_NOP_PROGRAM) begin
          tags[tg].p_op_done = 1;
          tags[tg].p_issued  = 0;
          continue;
        end
        if (tags[tg].cb && op.kind == idn_pkg::IDN_NOP_READ && ev.ev == idn_pkg::IDN_EV_TIMEOUT)
          n_cb_rdtmo++;
        if (op.kind == idn_pkg::IDN_NOP_READ) tags[tg].land_pend = 0;
        if (tags[tg].in_retry && tags[tg].op_done) continue;
        tags[tg].op_done = 1;
        tags[tg].issued  = 0;
      end
      if (ev.ev == idn_pkg::IDN_EV_TIMEOUT) n_tmo++;
    end
  endfunction

  // A channel reset took effect: what was on the channel and not finished is interrupted.
  function void chan_interrupt(int ch);
    foreach (level[d]) if (d / CFG.DIES_PER_CH == ch) level[d] = -1;
    foreach (tags[u]) begin
      // A copyback program issued on this channel is cut at RESET_DONE.
      if (tags[u].busy && tags[u].cb && tags[u].p_issued &&
          (tags[u].cmd.dst_die / CFG.DIES_PER_CH) == ch) begin
        tags[u].p_issued     = 0;
        tags[u].p_expect_cut = 1;
        tags[u].p_op_done    = 1;
        n_cb_pcut++;
      end
      if (tags[u].busy && tags[u].issued && (tags[u].cmd.die / CFG.DIES_PER_CH) == ch) begin
        tags[u].issued = 0;
        if (tags[u].land_pend) begin
          // Its data output ran: it ends at the reset (DATA_DONE), it is not issued again.
        end else if (idn_sched_pkg::sch_is_destructive(tags[u].cmd.kind)) begin
          tags[u].expect_cut = 1;
          tags[u].op_done    = 1;
        end else begin
          tags[u].reissues++;
          n_reissue++;
          if (tags[u].cb) n_cb_reiss++;
        end
      end
    end
  endfunction

  // The data output of a read ran to its end on the channel: its sectors are in their slots.
  function void landed(idn_pkg::idn_op_t op);
    for (int k = 0; k < ((op.tag[0] != op.tag[1]) ? 2 : 1); k++) begin
      int tg = op.tag[k];
      if (!tags[tg].busy) continue;
      if (op.retry) tags[tg].rt_landed = 1;
      else tags[tg].landed = 1;
      tags[tg].land_pend = 1;
    end
  endfunction

  // RESET_DONE of a channel: a read whose data output ran and whose OP_DONE the reset
  // dropped is complete (the scheduler frees it after its DATA_DONE); same-block order is
  // kept up to this point.
  function void chan_reset_done(int ch);
    foreach (tags[u]) begin
      if (tags[u].busy && tags[u].land_pend && (tags[u].cmd.die / CFG.DIES_PER_CH) == ch) begin
        tags[u].land_pend = 0;
        tags[u].rst_end   = 1;
        if (!tags[u].in_retry) tags[u].op_done = 1;
        n_land_cut++;
        if (tags[u].cb) n_cb_land_cut++;
      end
    end
  endfunction

  function void cut(int tg, idn_pkg::idn_nop_e kind);
    n_cut++;
    tr($sformatf("CUT tag %0d kind %0d", tg, kind));
    if (!tags[tg].busy) fail($sformatf("CUT for idle tag %0d", tg));
    if (tags[tg].cb) begin
      tag_t t = tags[tg];
      if (kind == idn_pkg::IDN_NOP_READ) begin
        // The read entry is cut only when the copyback was aborted before its grant.
        if (!t.aborted || t.issued || t.op_done || t.cb_head_v || t.r_cut)
          fail($sformatf("unexpected CUT of the read entry of copyback tag %0d", tg));
        tags[tg].r_cut   = 1;
        tags[tg].op_done = 1;
        n_cb_qcut++;
      end else if (kind == idn_pkg::IDN_NOP_PROGRAM) begin
        // The program entry: cut with its read before the grant, or after a discard, a
        // re-encode error or a channel reset after its issue.
        if ((t.p_op_done && !t.p_expect_cut) || t.p_issued ||
            !(t.p_expect_cut || (t.aborted && !t.cb_head_v && !t.cb_out)))
          fail($sformatf("unexpected CUT of the program entry of copyback tag %0d", tg));
        tags[tg].p_op_done    = 1;
        tags[tg].p_expect_cut = 0;
      end else begin
        fail($sformatf("CUT of copyback tag %0d with kind %0d", tg, kind));
      end
      return;
    end
    if (!tags[tg].expect_cut && !(tags[tg].aborted && !tags[tg].issued && !tags[tg].op_done))
      fail($sformatf("unexpected CUT for tag %0d", tg));
    tags[tg].op_done = 1;
  endfunction

  function void complete(int tg);
    if (!tags[tg].busy) fail($sformatf("completion of idle tag %0d", tg));
    tags[tg].busy = 0;
    n_done++;
  endfunction

  function int busy_count();
    int n = 0;
    foreach (tags[i]) n += tags[i].busy;
    return n;
  endfunction
endclass
