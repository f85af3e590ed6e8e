// idn_nand_phy: model of the NAND PHY of one channel and protocol checker of the NAND PHY
// interface of the specification. Each core cycle (sampled at the falling clock edge, when
// the controller's registered outputs are stable) it turns the we/re beats, cle, ale and the
// chip enables into command, address, data-in and data-out events of the selected die, in
// beat order. A byte requested by re in cycle c is driven back with dq_valid in cycle c + lat,
// in request order; bytes whose return cycle has dqs_gate low are dropped and reported.
// R/B# of each die follows the die's RDY with a sub-cycle random skew, and a busy edge is
// delayed by a random 0 .. T_WB - rb_fall_margin cycles (room for the two-flop synchronizer),
// so a controller that does not wait T_WB after the command sees a stale ready (rb_fall_dly
// set: every busy edge delayed by exactly that many cycles instead). Checks (each
// violation is an error): one chip enable at a time, no we with re, no cle with ale, one beat
// per command/address cycle, dq_oe with we, dqs_oe with data-in, beats only with a chip
// enable low, the timing registers T_CS, T_CH, T_CA, T_ADL, T_WHR, T_RHW, T_CCS (data out
// after a change read column, data in after a change write column), T_RR and T_WB against
// the programmed values; with chk_susp set, every suspend command no earlier than T_WB plus
// the R/B# synchronizer latency (SYNC_LAT) after the die's last busy command and only while
// the die's synchronized R/B# is low (its pin low SYNC_LAT cycles before the command: a
// program that ends within the synchronizer latency is the race the scheduler chapter
// allows; susp_rise_win widens that window for a pin that rose). Counts DQ-busy cycles
// (any we or re beat). With log_en set it keeps a bus log: every command cycle, and the
// first data-out cycle of each burst of page data (a burst ends with any other beat or a
// chip enable change). Poll latency monitor
// (always on): for each R/B# rise of a die (its RDY going high) while another die's page
// data output is open, a record of the die's next bus event (a status command or not,
// its cycle) and whether that other die output page data after the rise before any other
// command of its own (the busy period ended during its data output). Sector output times
// (with sect_bytes set): for every sector area of page data output, the cycles of its first
// and last data-out request beat.
class idn_nand_phy;
  typedef struct {
    longint due;
    logic [NB-1:0] m;
    logic [NB-1:0][7:0] d;
  } ret_t;
  typedef struct {
    longint cyc;
    int die;
    bit dout;  // 1: start of a page data-out burst, 0: command cycle (code)
    logic [7:0] code;
    longint nb;  // page data-out bytes of the channel before this cycle (n_pgb)
  } blog_t;

  string name;
  virtual idn_phy_if vif;
  idn_nand_die die[ND];
  int unsigned lat = 4;
  int unsigned rb_fall_margin = 4;  // R/B# shows busy by T_WB - margin cycles after the command
  int rb_fall_dly = -1;  // >= 0: every busy edge of R/B# exactly this many cycles late
  // Suspend check (off by default): PHY input flop and two-flop synchronizer of the
  // sequencer chapter's T_WB row.
  localparam int unsigned SYNC_LAT = 3;
  bit chk_susp;
  // A suspend may find the die's R/B# pin high only if it rose fewer than this many cycles
  // before the command (a test that counts the output register and margin sets it wider).
  int unsigned susp_rise_win = SYNC_LAT;
  int unsigned n_susp_chk;  // suspend commands checked
  longint rb_fall_c[ND], rb_rise_c[ND];  // last R/B# pin edges seen (core cycles)
  bit rb_pin[ND];
  int unsigned skew_max = CLK_HALF_PERIOD - 2;  // sub-cycle skew of R/B# edges
  idn_pkg::idn_ctl_t ctl;  // programmed opcode table and timings
  longint cyc;
  bit trace;  // +nand_trace: print every command, address and data burst

  ret_t rq[$];
  bit ce_low[ND], first_pend[ND], had_beat[ND], addr_last[ND], has_ca;
  bit has_ret, ccs_valid[ND], wb_valid[ND], wccs_valid[ND];
  longint ce_fall[ND], last_beat[ND], last_ca, last_ca_d[ND], last_addr_d[ND];
  longint last_ret, ccs_d[ND], wb_d[ND], rdy_d[ND];
  bit prev_rdy[ND];
  bit chk_poll = 1'b1;  // first status poll after a confirm no earlier than POLL_FIRST_*
  idn_pkg::idn_tim_e conf_poll[ND];  // POLL_FIRST register of the last confirm
  bit conf_valid[ND];
  longint conf_d[ND];

  // Statistics
  longint n_cyc, n_busy, n_data_busy;
  int unsigned n_lost;
  int unsigned n_opcode[256];  // command cycles per opcode (functional coverage summary)
  bit log_en;
  blog_t blog[$];
  bit dout_run;  // the last beat was page data out of the selected die

  // Poll latency monitor records.
  typedef struct {
    int die;
    longint rise;  // cycle RDY went high
    longint busy;  // cycles from the command or data beat that made the die busy
    logic [7:0] conf;  // that beat's command (the last command before the busy phase)
    int xdie;  // die whose page data output was open at the rise
    longint nb_x0;  // n_pgb at the first page data-out beat of that output
    longint nb_rise;  // page data-out bytes of the channel at the rise (n_pgb)
    longint poll;  // cycle of the die's next bus event after the rise
    longint nb_poll;
    longint last_pd;  // last page data-out beat (any die) before that event
    int unsigned st_rise;  // status commands of the other dies (not die, not xdie) so far
    int unsigned st_poll;
    bit polled;  // that event was a status command
    bit during;  // xdie output page data after the rise, before another command of its own
    bit fin_p, fin_x;
  } plat_t;
  plat_t plat[$];  // finished records
  plat_t plat_pend[ND];
  bit plat_pv[ND];
  longint n_pgb;  // page data-out bytes of the channel (every die)
  longint pdout_last[ND];  // last page data-out beat of each die
  longint pdout_nb0[ND];  // n_pgb at the first page data-out beat of its open output
  longint pdout_any;  // last page data-out beat of any die
  int unsigned n_stat[ND];  // status commands per die
  bit pdout_open[ND];  // no command other than a column change since that beat
  logic [7:0] last_cmd[ND];

  // Sector output times: the areas counted from the first byte of each page data output.
  typedef struct {
    int die;
    longint first;  // cycle of the area's first data-out request beat
    longint last;  // cycle of its last one
  } sect_t;
  int unsigned sect_bytes;  // sector area of the page data outputs (0: not recorded)
  sect_t slog[$];
  int unsigned sect_cnt[ND];  // bytes of the open area
  longint sect_first[ND];

  function new(string name, virtual idn_phy_if vif, int unsigned page_size, int unsigned ch);
    this.name = name;
    this.vif = vif;
    trace = $test$plusargs("nand_trace");
    for (int d = 0; d < ND; d++) begin
      die[d] = new($sformatf("%s.die%0d", name, d), d, ch * ND + d, page_size);
      prev_rdy[d] = 1;
      rdy_d[d] = -1000000;
      rb_pin[d] = 1;
      rb_fall_c[d] = -1000000;
      rb_rise_c[d] = -1000000;
    end
    for (int i = 0; i < IDN_OPT_NUM; i++) ctl.opt[i] = idn_pkg::idn_opt_reset_value(idn_opt_e'(i));
    clear_state();
  endfunction

  // Program the controller settings the model checks against (and the dies decode with).
  function void set_ctl(idn_pkg::idn_ctl_t c);
    ctl = c;
    foreach (die[d]) die[d].set_ctl(c);
  endfunction

  function int unsigned tim(idn_pkg::idn_tim_e t);
    return ctl.tim[t];
  endfunction

  function bit is_status(logic [7:0] b);
    return (ctl.opt[IDN_OPT_READ_STATUS].en && b == ctl.opt[IDN_OPT_READ_STATUS].code) ||
           (ctl.opt[IDN_OPT_READ_STAT_EN].en && b == ctl.opt[IDN_OPT_READ_STAT_EN].code);
  endfunction

  // The first status command after a page read, program or erase confirm comes no earlier
  // than the first-poll register of its kind; any other command ends the check.
  function void check_poll(int d, logic [7:0] b);
    if (!chk_poll) return;
    if (is_status(b) && conf_valid[d] && cyc - conf_d[d] < tim(conf_poll[d]))
      err($sformatf(
          "first status poll %0d cycles after the confirm, %s is %0d",
          cyc - conf_d[d],
          conf_poll[d].name(),
          tim(
              conf_poll[d]
          )
          ));
    conf_valid[d] = 0;
    if (ctl.opt[IDN_OPT_READ_2].en && b == ctl.opt[IDN_OPT_READ_2].code) begin
      conf_valid[d] = 1;
      conf_poll[d]  = IDN_TIM_POLL_R;
    end
    if (ctl.opt[IDN_OPT_PROG_2].en && b == ctl.opt[IDN_OPT_PROG_2].code) begin
      conf_valid[d] = 1;
      conf_poll[d]  = IDN_TIM_POLL_P;
    end
    if (ctl.opt[IDN_OPT_ERASE_2].en && b == ctl.opt[IDN_OPT_ERASE_2].code) begin
      conf_valid[d] = 1;
      conf_poll[d]  = IDN_TIM_POLL_E;
    end
    if (conf_valid[d]) conf_d[d] = cyc;
  endfunction

  // A suspend command to die d in this cycle: T_WB plus SYNC_LAT after the die's last busy
  // command, and the die's R/B# pin low SYNC_LAT cycles ago (its synchronized level low);
  // a pin that rose counts as low for susp_rise_win cycles.
  function void check_susp(int d);
    longint s = cyc - longint'(SYNC_LAT);
    bit low_sync = rb_fall_c[d] <= s &&
        (!rb_pin[d] || rb_rise_c[d] > cyc - longint'(susp_rise_win));
    n_susp_chk++;
    if (wb_valid[d] && cyc - wb_d[d] < longint'(tim(IDN_TIM_WB) + SYNC_LAT))
      err($sformatf(
          "suspend to die %0d %0d cycles after its busy command, T_WB + %0d = %0d required",
          d,
          cyc - wb_d[d],
          SYNC_LAT,
          tim(
              IDN_TIM_WB
          ) + SYNC_LAT
          ));
    if (!low_sync)
      err($sformatf(
          "suspend to die %0d with its synchronized R/B# high (pin %0b, fall %0d, rise %0d: %s)",
          d,
          rb_pin[d],
          rb_fall_c[d],
          rb_rise_c[d],
          $sformatf(
              "%0d cycles before the command, fewer than %0d allowed",
              cyc - rb_rise_c[d],
              susp_rise_win
          )
          ));
  endfunction

  function bit is_colchg(logic [7:0] b);
    return (ctl.opt[IDN_OPT_CHG_COL_1].en && b == ctl.opt[IDN_OPT_CHG_COL_1].code) ||
           (ctl.opt[IDN_OPT_CHG_COL_EN].en && b == ctl.opt[IDN_OPT_CHG_COL_EN].code) ||
           (ctl.opt[IDN_OPT_CHG_COL_2].en && b == ctl.opt[IDN_OPT_CHG_COL_2].code);
  endfunction

  function void plat_done(int d);
    if (plat_pv[d] && plat_pend[d].fin_p && plat_pend[d].fin_x) begin
      plat.push_back(plat_pend[d]);
      plat_pv[d] = 0;
    end
  endfunction

  // Status commands so far of the dies other than d and x.
  function int unsigned stat_other(int d, int x);
    int unsigned n = 0;
    for (int e = 0; e < ND; e++) if (e != d && e != x) n += n_stat[e];
    return n;
  endfunction

  // RDY of die d went high: open a record when another die's page data output is open.
  function void plat_rise(int d);
    int x = -1;
    plat_pv[d] = 0;
    for (int e = 0; e < ND; e++)
    if (e != d && pdout_open[e] && (x < 0 || pdout_last[e] > pdout_last[x])) x = e;
    if (x < 0) return;
    plat_pend[d] = '{
        die: d,
        rise: cyc,
        busy: cyc - wb_d[d],
        conf: last_cmd[d],
        xdie: x,
        nb_x0: pdout_nb0[x],
        nb_rise: n_pgb,
        poll: 0,
        nb_poll: 0,
        last_pd: 0,
        st_rise: stat_other(d, x),
        st_poll: 0,
        polled: 0,
        during: 0,
        fin_p: 0,
        fin_x: 0
    };
    plat_pv[d] = 1;
  endfunction

  // A bus event of die d: a command (cmd set, code b) or a data-out beat (page data if pg).
  function void plat_event(int d, bit cmd, logic [7:0] b, bit pg);
    if (plat_pv[d] && !plat_pend[d].fin_p) begin
      plat_pend[d].fin_p = 1;
      plat_pend[d].poll = cyc;
      plat_pend[d].nb_poll = n_pgb;
      plat_pend[d].last_pd = pdout_any;
      plat_pend[d].st_poll = stat_other(d, plat_pend[d].xdie);
      plat_pend[d].polled = cmd && is_status(b);
      plat_done(d);
    end
    for (int e = 0; e < ND; e++) begin
      if (e == d || !plat_pv[e] || plat_pend[e].fin_x || plat_pend[e].xdie != d) continue;
      if (!cmd && pg) begin
        plat_pend[e].during = 1;
        plat_pend[e].fin_x  = 1;
      end else if (cmd && !is_colchg(b)) begin
        plat_pend[e].fin_x = 1;
      end
      plat_done(e);
    end
    if (cmd) last_cmd[d] = b;
    if (cmd && is_status(b)) n_stat[d]++;
    if (cmd && !is_colchg(b)) pdout_open[d] = 0;
    if (!cmd && pg) begin
      if (!pdout_open[d]) begin
        pdout_nb0[d] = n_pgb;
        sect_cnt[d]  = 0;
      end
      pdout_open[d] = 1;
      pdout_last[d] = cyc;
      pdout_any = cyc;
    end
  endfunction

  // A page data-out byte of die d (after plat_event, which opens a new output).
  function void sect_byte(int d);
    if (sect_bytes == 0) return;
    if (sect_cnt[d] == 0) sect_first[d] = cyc;
    sect_cnt[d]++;
    if (sect_cnt[d] >= sect_bytes) begin
      slog.push_back('{die: d, first: sect_first[d], last: cyc});
      sect_cnt[d] = 0;
    end
  endfunction

  // The first sector area of die x's page data output whose last beat is at or after cycle c
  // (the sector in progress at c, or the next one when c falls between two); 0 when none.
  // first, last: the cycles of its first and last beat.
  function bit sect_at(int x, longint c, output longint first, output longint last);
    bit found = 0;
    first = 0;
    last  = 0;
    for (int i = slog.size() - 1; i >= 0 && slog[i].last >= c; i--) begin
      if (slog[i].die == x) begin
        first = slog[i].first;
        last  = slog[i].last;
        found = 1;
      end
    end
    return found;
  endfunction

  // One line naming every opcode seen on the bus and how often.
  function void report();
    string s = "";
    foreach (n_opcode[i]) if (n_opcode[i] != 0) s = {s, $sformatf(" %02Xh:%0d", i, n_opcode[i])};
    $display("IDN-COVER %s commands%s", name, s);
  endfunction

  function void err(string msg);
    idn_nand_log::err(name, msg);
  endfunction

  function void clear_state();
    rq.delete();
    dout_run = 0;
    has_ca   = 0;
    has_ret  = 0;
    for (int d = 0; d < ND; d++) begin
      ce_low[d] = 0;
      first_pend[d] = 0;
      had_beat[d] = 0;
      addr_last[d] = 0;
      ccs_valid[d] = 0;
      wccs_valid[d] = 0;
      wb_valid[d] = 0;
      conf_valid[d] = 0;
      last_ca_d[d] = -1000000;
      plat_pv[d] = 0;
      pdout_open[d] = 0;
      sect_cnt[d] = 0;
    end
  endfunction

  function void clear_stats();
    n_cyc = 0;
    n_busy = 0;
    n_data_busy = 0;
    foreach (die[d]) die[d].n_dout_data = 0;
  endfunction

  task run();
    fork
      main_loop();
    join_none
    for (int d = 0; d < ND; d++) begin
      automatic int dd = d;
      fork
        rb_loop(dd);
      join_none
    end
  endtask

  task rb_loop(int d);
    vif.rb_n[d] = 1'b1;
    forever begin
      @(negedge vif.clk);
      if (die[d].ready() != vif.rb_n[d]) begin
        if (!die[d].ready() && rb_fall_dly >= 0) repeat (rb_fall_dly) @(negedge vif.clk);
        else if (!die[d].ready() && tim(IDN_TIM_WB) > rb_fall_margin)
          repeat ($urandom_range(tim(IDN_TIM_WB) - rb_fall_margin, 0)) @(negedge vif.clk);
        #($urandom_range(skew_max, 1));
        vif.rb_n[d] = die[d].ready();
      end
    end
  endtask

  task main_loop();
    vif.dq_valid = '0;
    vif.dq_in = '0;
    forever begin
      @(negedge vif.clk);
      cyc++;
      idn_nand_log::cyc = cyc;
      step();
    end
  endtask

  function void step();
    phy_req_t r;
    ret_t e;
    logic [NB-1:0] m;
    logic [NB-1:0][7:0] dq;
    r = vif.req;
    // Dies advance; remember when each became ready (T_RR).
    for (int d = 0; d < ND; d++) begin
      die[d].tick(cyc);
      if (die[d].ready() && !prev_rdy[d]) begin
        rdy_d[d] = cyc;
        plat_rise(d);
      end
      prev_rdy[d] = die[d].ready();
      if (vif.rb_n[d] !== rb_pin[d]) begin
        rb_pin[d] = vif.rb_n[d];
        if (rb_pin[d]) rb_rise_c[d] = cyc;
        else rb_fall_c[d] = cyc;
      end
    end
    if (!vif.rst_n) begin
      vif.dq_valid = '0;
      clear_state();
      return;
    end
    // Return path of this cycle.
    m  = '0;
    dq = '0;
    while (rq.size() != 0 && rq[0].due <= cyc) begin
      e = rq.pop_front();
      if (e.due != cyc) err("return pipeline out of order");
      m  = e.m;
      dq = e.d;
    end
    if (m != '0 && !r.dqs_gate) begin
      n_lost += $countones(m);
      err($sformatf("%0d data-out bytes returned with dqs_gate low: lost", $countones(m)));
      m = '0;
    end
    vif.dq_valid = m;
    vif.dq_in = dq;
    check(r);
  endfunction

  function void check(phy_req_t r);
    logic [ND-1:0] low;
    int sel;
    bit anyw, anyr, data_out;
    logic [7:0] b;
    ret_t e;
    low = ~r.ce_n;
    sel = -1;
    n_cyc++;
    if ($countones(low) > 1) err($sformatf("more than one CE# low (%b)", r.ce_n));
    for (int d = 0; d < ND; d++) begin
      if (low[d] != ce_low[d]) dout_run = 0;
      if (low[d]) sel = d;
      if (low[d] && !ce_low[d]) begin
        ce_low[d] = 1;
        ce_fall[d] = cyc;
        first_pend[d] = 1;
      end
      if (!low[d] && ce_low[d]) begin
        ce_low[d] = 0;
        if (had_beat[d] && cyc - last_beat[d] < tim(IDN_TIM_CH))
          err($sformatf(
              "T_CH: CE#%0d high %0d cycles after the last beat, %0d required",
              d,
              cyc - last_beat[d],
              tim(
                  IDN_TIM_CH
              )
              ));
        had_beat[d] = 0;
      end
    end
    anyw = |r.we;
    anyr = |r.re;
    if (anyw || anyr) n_busy++;
    if (anyr || (anyw && !r.cle && !r.ale)) n_data_busy++;
    if (anyw && anyr) err("we and re in one cycle");
    if (r.cle && r.ale) err("cle and ale in one cycle");
    if (!(anyw || anyr)) return;
    if (sel < 0) begin
      err("we or re beat with no CE# low");
      return;
    end
    if (first_pend[sel]) begin
      if (cyc - ce_fall[sel] < tim(IDN_TIM_CS))
        err($sformatf(
            "T_CS: first beat %0d cycles after CE#%0d low, %0d required",
            cyc - ce_fall[sel],
            sel,
            tim(
                IDN_TIM_CS
            )
            ));
      first_pend[sel] = 0;
    end
    last_beat[sel] = cyc;
    had_beat[sel]  = 1;
    if (anyw) dout_run = 0;
    if (anyw) begin
      if (!r.dq_oe) err("we beat without dq_oe");
      if (has_ret && cyc - last_ret < tim(IDN_TIM_RHW))
        err($sformatf(
            "T_RHW: we %0d cycles after the last data-out byte, %0d required",
            cyc - last_ret,
            tim(
                IDN_TIM_RHW
            )
            ));
    end
    if (anyw && (r.cle || r.ale)) begin
      if ($countones(r.we) != 1) err($sformatf("command/address cycle with we = %b", r.we));
      if (has_ca && cyc - last_ca < tim(IDN_TIM_CA))
        err($sformatf(
            "T_CA: command/address beats %0d cycles apart, %0d required",
            cyc - last_ca,
            tim(
                IDN_TIM_CA
            )
            ));
      b = '0;
      for (int i = 0; i < NB; i++) if (r.we[i]) b = r.dq[i];
      if (r.cle) begin
        bit was_rdy;
        if (wb_valid[sel] && cyc - wb_d[sel] < tim(IDN_TIM_WB) && is_status(b))
          err($sformatf(
              "T_WB: status command %02Xh %0d cycles after a busy command, %0d required",
              b,
              cyc - wb_d[sel],
              tim(
                  IDN_TIM_WB
              )
              ));
        if (chk_susp && ctl.opt[IDN_OPT_SUSPEND].en && b == ctl.opt[IDN_OPT_SUSPEND].code)
          check_susp(sel);
        was_rdy = die[sel].ready();
        if (trace) idn_nand_log::info(name, $sformatf("die %0d command %02Xh", sel, b));
        check_poll(sel, b);
        plat_event(sel, 1'b1, b, 1'b0);
        n_opcode[b]++;
        if (log_en) blog.push_back('{cyc: cyc, die: sel, dout: 1'b0, code: b, nb: n_pgb});
        die[sel].cmd(b, cyc);
        if (was_rdy && !die[sel].ready()) begin
          wb_valid[sel] = 1;
          wb_d[sel] = cyc;
        end
        if (ctl.opt[IDN_OPT_CHG_COL_2].en && b == ctl.opt[IDN_OPT_CHG_COL_2].code) begin
          ccs_valid[sel] = 1;
          ccs_d[sel] = cyc;
        end
        if (ctl.opt[IDN_OPT_CHG_WCOL].en && b == ctl.opt[IDN_OPT_CHG_WCOL].code)
          wccs_valid[sel] = 1;
        addr_last[sel] = 0;
      end else begin
        if (trace) idn_nand_log::info(name, $sformatf("die %0d address %02Xh", sel, b));
        die[sel].addr(b, cyc);
        addr_last[sel]   = 1;
        last_addr_d[sel] = cyc;
      end
      has_ca = 1;
      last_ca = cyc;
      last_ca_d[sel] = cyc;
    end else if (anyw) begin
      bit was_rdy;
      if (!r.dqs_oe) err("data-in beat without dqs_oe");
      if (addr_last[sel] && cyc - last_addr_d[sel] < tim(IDN_TIM_ADL))
        err($sformatf(
            "T_ADL: data-in %0d cycles after the last address beat, %0d required",
            cyc - last_addr_d[sel],
            tim(
                IDN_TIM_ADL
            )
            ));
      if (wccs_valid[sel] && cyc - last_addr_d[sel] < tim(IDN_TIM_CCS))
        err($sformatf(
            "T_CCS: data-in %0d cycles after the change write column address, %0d required",
            cyc - last_addr_d[sel],
            tim(
                IDN_TIM_CCS
            )
            ));
      wccs_valid[sel] = 0;
      addr_last[sel] = 0;
      was_rdy = die[sel].ready();
      for (int i = 0; i < NB; i++) if (r.we[i]) die[sel].din(r.dq[i], cyc);
      if (was_rdy && !die[sel].ready()) begin  // set features starts its busy time
        wb_valid[sel] = 1;
        wb_d[sel] = cyc;
      end
    end
    if (anyr) begin
      if (!r.dqs_gate) err("re beat with dqs_gate low");
      if (wb_valid[sel] && cyc - wb_d[sel] < tim(IDN_TIM_WB)) begin
        err($sformatf(
            "T_WB: re %0d cycles after a busy command, %0d required",
            cyc - wb_d[sel],
            tim(
                IDN_TIM_WB
            )
            ));
      end
      if (cyc - last_ca_d[sel] < tim(IDN_TIM_WHR))
        err($sformatf(
            "T_WHR: re %0d cycles after the last command/address beat, %0d required",
            cyc - last_ca_d[sel],
            tim(
                IDN_TIM_WHR
            )
            ));
      if (ccs_valid[sel] && cyc - ccs_d[sel] < tim(IDN_TIM_CCS))
        err($sformatf(
            "T_CCS: re %0d cycles after the change-column confirm, %0d required",
            cyc - ccs_d[sel],
            tim(
                IDN_TIM_CCS
            )
            ));
      e.due = cyc + lat;
      e.m   = r.re;
      e.d   = '0;
      for (int i = 0; i < NB; i++) begin
        if (r.re[i]) begin
          e.d[i] = die[sel].dout(cyc, data_out);
          plat_event(sel, 1'b0, 8'h00, data_out && die[sel].out_mode == idn_nand_die::O_DATA);
          if (data_out && die[sel].out_mode == idn_nand_die::O_DATA) begin
            n_pgb++;
            sect_byte(sel);
          end
          if (data_out && die[sel].out_mode == idn_nand_die::O_DATA && !dout_run) begin
            dout_run = 1;
            if (log_en)
              blog.push_back('{cyc: cyc, die: sel, dout: 1'b1, code: 8'h00, nb: n_pgb});
          end
          if (data_out && cyc - rdy_d[sel] < tim(IDN_TIM_RR))
            err($sformatf(
                "T_RR: data-out request %0d cycles after ready, %0d required",
                cyc - rdy_d[sel],
                tim(
                    IDN_TIM_RR
                )
                ));
        end
      end
      rq.push_back(e);
      has_ret = 1;
      last_ret = e.due;
      addr_last[sel] = 0;
    end
  endfunction
endclass
