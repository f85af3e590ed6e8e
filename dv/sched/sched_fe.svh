// sched_fe: front-end driver. Sends random commands to random dies against the per-die
// credits (checking that credits never exceed the queue depth), chooses free tags, makes
// many commands collide on a few blocks, and often follows a single-plane read or program
// with its two-plane partner. Also sends random aborts of busy tags. Copybacks (+cb_pct)
// take a credit of the source die and one of the destination die (two of one die) in one
// cycle, and no command follows in the next cycle; their destination is the source die
// (another block, or another page of the block), another die of the channel or a die of
// another channel, on the same four blocks. With +cb_pairs every command is a two-plane
// copyback, program or read on a die pair (2d, 2d+1), copybacks in both directions.
class sched_fe;
  virtual idn_sched_if #(
      .NCH(CFG.NUM_CH),
      .ND (NUM_DIES)
  ) vif;
  sched_sb sb;
  sched_cfg cfg;
  int credits[NUM_DIES];
  int sent;
  bit enable;
  bit rand_en;
  bit have_partner;
  idn_pkg::idn_cmd_t partner;
  idn_pkg::idn_cmd_t directed[$];
  bit cb_gap;
  int last_tag;  // tag of the last command

  localparam int unsigned SPP = CFG.PAGE_BYTES / CFG.SECTOR_BYTES;

  function new(
  virtual idn_sched_if #(
      .NCH(CFG.NUM_CH),
      .ND (NUM_DIES)
  ) v,
  sched_sb s,
  sched_cfg c);
    vif = v;
    sb = s;
    cfg = c;
    sent = 0;
    enable = 1;
    rand_en = 1;
    reset();
  endfunction

  function void reset();
    foreach (credits[d]) credits[d] = CFG.DIE_Q_DEPTH;
    have_partner = 0;
    cb_gap = 0;
  endfunction

  function idn_pkg::idn_smask_t rand_mask(logic [1:0] pm);
    idn_pkg::idn_smask_t m = '0;
    for (int p = 0; p < 2; p++) begin
      if (pm[p]) begin
        logic [15:0] s;
        s = 16'($urandom()) & 16'((1 << SPP) - 1);
        if (s == 0) s = 16'(1 << $urandom_range(0, SPP - 1));
        m[p*16+:16] = s;
      end
    end
    return m;
  endfunction

  function int free_tag();
    int start = $urandom_range(0, CFG.NUM_TAGS - 1);
    for (int i = 0; i < CFG.NUM_TAGS; i++) begin
      int t = (start + i) % CFG.NUM_TAGS;
      if (!sb.tags[t].busy) return t;
    end
    return -1;
  endfunction

  // A copyback from die src: destination on the same die, another die of the channel or a
  // die of another channel (when the configuration has them).
  function idn_pkg::idn_cmd_t rand_cb(int src, logic [1:0] pm);
    idn_pkg::idn_cmd_t c = '0;
    int w = $urandom_range(0, 2);
    int ch = src / CFG.DIES_PER_CH;
    int dst = src;
    if (w == 1) dst = ch * CFG.DIES_PER_CH + (src % CFG.DIES_PER_CH + 1) % CFG.DIES_PER_CH;
    if (w == 2)
      dst = ((ch + 1) % CFG.NUM_CH) * CFG.DIES_PER_CH + $urandom_range(0, CFG.DIES_PER_CH - 1);
    c.kind       = idn_pkg::IDN_NOP_COPYBACK;
    c.die        = idn_pkg::IDN_DIE_W'(src);
    c.plane_mask = pm;
    c.block      = 16'($urandom_range(0, 3));
    c.page       = 16'($urandom_range(0, 3));
    c.sect_mask  = rand_mask(pm);
    c.t          = idn_pkg::idn_t_t'(CFG.T_MAX);
    c.dst_die    = idn_pkg::IDN_DIE_W'(dst);
    c.dst_block  = 16'($urandom_range(0, 3));
    c.dst_page   = 16'($urandom_range(0, 3));
    // Onto its own source page is the firmware's error: another page then.
    if (dst == src && c.dst_block == c.block && c.dst_page == c.page)
      c.dst_page = 16'((c.page + 1) % 4);
    c.dst_t = idn_pkg::idn_t_t'($urandom_range(CFG.T_MIN, CFG.T_MAX));
    return c;
  endfunction

  // +cb_pairs: two-plane traffic on a die pair, half copybacks (either direction).
  function idn_pkg::idn_cmd_t pair_cmd();
    idn_pkg::idn_cmd_t c = '0;
    int pr = $urandom_range(0, NUM_DIES / 2 - 1);
    int a = 2 * pr + $urandom_range(0, 1);
    int r = $urandom_range(0, 99);
    if (r < 50) begin
      c = rand_cb(a, 2'b11);
      c.dst_die = idn_pkg::IDN_DIE_W'(a ^ 1);
      c.sect_mask = {2{16'((1 << SPP) - 1)}};
      return c;
    end
    c.kind = (r < 75) ? idn_pkg::IDN_NOP_PROGRAM : idn_pkg::IDN_NOP_READ;
    c.die = idn_pkg::IDN_DIE_W'(a);
    c.plane_mask = 2'b11;
    c.block = 16'($urandom_range(0, 3));
    c.page = 16'($urandom_range(0, 3));
    c.t = idn_pkg::idn_t_t'(CFG.T_MAX);
    c.sect_mask = (c.kind == idn_pkg::IDN_NOP_PROGRAM) ? {2{16'((1 << SPP) - 1)}} :
        rand_mask(2'b11);
    return c;
  endfunction

  // Credits a command needs of die d.
  function int need(idn_pkg::idn_cmd_t c, int d);
    int n = (c.die == d) ? 1 : 0;
    if (c.kind == idn_pkg::IDN_NOP_COPYBACK && c.dst_die == d) n++;
    return n;
  endfunction

  function idn_pkg::idn_cmd_t rand_cmd();
    idn_pkg::idn_cmd_t c = '0;
    int r = $urandom_range(0, 99);
    if (cfg.cb_pairs) return pair_cmd();
    if (cfg.cb_pct != 0 && $urandom_range(0, 99) < cfg.cb_pct) begin
      logic [1:0] pm = ($urandom_range(0, 99) < 50) ? (2'b01 << $urandom_range(0, 1)) : 2'b11;
      return rand_cb($urandom_range(0, NUM_DIES - 1), pm);
    end
    c.die = idn_pkg::IDN_DIE_W'($urandom_range(0, NUM_DIES - 1));
    c.kind = (r < 55) ? idn_pkg::IDN_NOP_READ : (r < 85) ? idn_pkg::IDN_NOP_PROGRAM :
             (r < 96) ? idn_pkg::IDN_NOP_ERASE : idn_pkg::IDN_NOP_READ_STATUS;
    c.plane_mask = ($urandom_range(0, 99) < 75) ? (2'b01 << $urandom_range(0, 1)) : 2'b11;
    c.block = 16'($urandom_range(0, 3));
    c.page = 16'($urandom_range(0, 3));
    c.t = idn_pkg::idn_t_t'(CFG.T_MAX);
    if (c.kind == idn_pkg::IDN_NOP_READ || c.kind == idn_pkg::IDN_NOP_PROGRAM)
      c.sect_mask = rand_mask(c.plane_mask);
    if (c.kind == idn_pkg::IDN_NOP_READ_STATUS) c.plane_mask = 2'b00;
    return c;
  endfunction

  function void step();
    for (int d = 0; d < NUM_DIES; d++) begin
      if (vif.cmd_credit[d]) begin
        credits[d]++;
        if (credits[d] > CFG.DIE_Q_DEPTH) sb.fail($sformatf("die %0d credit overflow", d));
      end
    end
    vif.cmd_valid   <= 1'b0;
    vif.abort_valid <= 1'b0;
    if (cb_gap) begin
      // No command in the cycle after a copyback (its program entry is inserted then).
      cb_gap = 0;
    end else if (enable && ($urandom_range(0, 99) < 40)) begin
      idn_pkg::idn_cmd_t c;
      int t;
      if (directed.size() != 0) c = directed[0];
      else if (have_partner) c = partner;
      else c = rand_cmd();
      t = free_tag();
      if (t >= 0 && credits[c.die] >= need(
              c, c.die
          ) && credits[c.dst_die] >= need(
              c, c.dst_die
          ) && (directed.size() != 0 || (rand_en && sent < cfg.ncmd))) begin
        c.tag = idn_pkg::idn_tag_t'(t);
        last_tag = t;
        credits[c.die]--;
        if (c.kind == idn_pkg::IDN_NOP_COPYBACK) begin
          credits[c.dst_die]--;
          cb_gap = 1;
        end
        vif.cmd       <= c;
        vif.cmd_valid <= 1'b1;
        sb.accept(c);
        if (directed.size() != 0) void'(directed.pop_front());
        else sent++;
        if (have_partner) have_partner = 0;
        else if (($countones(
                c.plane_mask
            ) == 1) && !cfg.cb_pairs && ($urandom_range(
                0, 99
            ) < cfg.pair_pct) &&
                (c.kind == idn_pkg::IDN_NOP_READ || c.kind == idn_pkg::IDN_NOP_PROGRAM)) begin
          partner            = c;
          partner.plane_mask = ~c.plane_mask;
          partner.sect_mask  = rand_mask(partner.plane_mask);
          have_partner       = 1;
        end
      end
    end
    if (enable && rand_en && cfg.abort_pct != 0 && ($urandom_range(0, 999) < cfg.abort_pct)) begin
      int t = $urandom_range(0, CFG.NUM_TAGS - 1);
      if (sb.tags[t].busy && !sb.tags[t].in_retry) begin
        vif.abort_valid <= 1'b1;
        vif.abort_tag   <= idn_pkg::idn_tag_t'(t);
        sb.tags[t].aborted = 1;
        sb.n_abort++;
      end
    end
  endfunction

  function bit credits_full();
    foreach (credits[d]) if (credits[d] != CFG.DIE_Q_DEPTH) return 0;
    return 1;
  endfunction
endclass
