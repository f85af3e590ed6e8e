// idn_chan_test: base of the channel tests. Builds the control struct from the register
// reset values of the specification (opcode table from idn_opt_reset_value, NAND timings,
// timeouts, ADDR_FMT, CTRL.SCR_EN), gives operation builders and page helpers, and leaves
// body() to each test. A test ends by wait_idle() and returns; the testbench top checks
// the error count.
class idn_chan_test;
  idn_chan_env env;
  idn_pkg::idn_ctl_t ctl;
  int unsigned next_tag;
  int unsigned next_id;
  longint max_cycles = 2000000;

  function new(idn_chan_env env);
    this.env = env;
    ctl = reset_ctl();
  endfunction

  static function idn_pkg::idn_ctl_t reset_ctl();
    idn_pkg::idn_ctl_t c;
    c = '0;
    for (int i = 0; i < IDN_OPT_NUM; i++) c.opt[i] = idn_opt_reset_value(idn_opt_e'(i));
    c.tim[IDN_TIM_CA] = 4;
    c.tim[IDN_TIM_ADL] = 60;
    c.tim[IDN_TIM_WHR] = 48;
    c.tim[IDN_TIM_RHW] = 40;
    c.tim[IDN_TIM_CCS] = 80;
    c.tim[IDN_TIM_WB] = 40;
    c.tim[IDN_TIM_RR] = 8;
    c.tim[IDN_TIM_CS] = 8;
    c.tim[IDN_TIM_CH] = 2;
    c.tim[IDN_TIM_FEAT] = 400;
    c.tim[IDN_TIM_POLL_R] = 3000;
    c.tim[IDN_TIM_POLL_P] = 8000;
    c.tim[IDN_TIM_POLL_E] = 8000;
    c.tim[IDN_TIM_POLL_I] = 64;
    c.tim[IDN_TIM_RST] = 4000;
    c.tmo[IDN_TMO_READ] = 400000;
    c.tmo[IDN_TMO_PROG] = 4000000;
    c.tmo[IDN_TMO_ERASE] = 16000000;
    c.tmo[IDN_TMO_RESET] = 400000;
    c.tmo[IDN_TMO_OTHER] = 40000;
    c.page_bits = 8;
    c.scr_en = 1;
    c.susp_en = 0;
    c.susp_min_run = 1000;
    c.susp_max = 4;
    c.erased_thresh = 64;
    c.prog_quota = IDN_SLOT_W'(CFG.BUF_SECTORS / 2);
    return c;
  endfunction

  // Die busy times short enough for unit tests, and poll times that fit them.
  function void fast_dies(int unsigned t_r = 600, int unsigned t_prog = 1500,
                          int unsigned t_bers = 2500);
    foreach (env.phy.die[d]) begin
      env.phy.die[d].t_r = t_r;
      env.phy.die[d].t_prog = t_prog;
      env.phy.die[d].t_bers = t_bers;
      env.phy.die[d].t_rst = 500;
      env.phy.die[d].t_feat = ctl.tim[IDN_TIM_FEAT];
    end
    ctl.tim[IDN_TIM_POLL_R] = IDN_TIM_W'(t_r / 2);
    ctl.tim[IDN_TIM_POLL_P] = IDN_TIM_W'(t_prog / 2);
    ctl.tim[IDN_TIM_POLL_E] = IDN_TIM_W'(t_bers / 2);
    ctl.tim[IDN_TIM_RST] = 600;
  endfunction

  // Random legal timings (each at least 1; T_WB covers the R/B# synchronizer and skew).
  function void random_timings();
    ctl.tim[IDN_TIM_CA] = $urandom_range(6, 1);
    ctl.tim[IDN_TIM_ADL] = $urandom_range(70, 4);
    ctl.tim[IDN_TIM_WHR] = $urandom_range(50, 4);
    ctl.tim[IDN_TIM_RHW] = $urandom_range(40, 2);
    ctl.tim[IDN_TIM_CCS] = $urandom_range(80, 4);
    ctl.tim[IDN_TIM_WB] = $urandom_range(40, 8);
    ctl.tim[IDN_TIM_RR] = $urandom_range(10, 1);
    ctl.tim[IDN_TIM_CS] = $urandom_range(10, 1);
    ctl.tim[IDN_TIM_CH] = $urandom_range(5, 1);
    ctl.tim[IDN_TIM_POLL_I] = $urandom_range(100, 16);
  endfunction

  function void random_backpressure(int unsigned lo = 30);
    env.bufm.p_ready = $urandom_range(100, lo);
    env.nxt.p_ready = $urandom_range(100, lo);
    env.fsink.p_ready = $urandom_range(100, lo);
    env.dsink.p_ready = $urandom_range(100, lo);
    env.bufm.lat = $urandom_range(4, 1);
    env.nxt.lat = $urandom_range(4, 1);
  endfunction

  function void apply();
    env.set_ctl(ctl);
  endfunction

  function idn_pkg::idn_tag_t new_tag();
    next_tag = (next_tag + 1) % CFG.NUM_TAGS;
    return idn_tag_t'(next_tag);
  endfunction

  function idn_chan_op_rec mk(idn_pkg::idn_nop_e kind, int unsigned d, logic [1:0] pmask = 2'b01,
                              int unsigned blk = 0, int unsigned pg = 0,
                              idn_pkg::idn_smask_t smask = '0, int unsigned t = CFG.T_MAX);
    idn_pkg::idn_op_t o;
    idn_chan_op_rec   r;
    o = '0;
    o.kind = kind;
    o.ldie = IDN_LDIE_W'(d);
    o.plane_mask = pmask;
    o.block = IDN_BLOCK_W'(blk);
    o.page = IDN_PAGE_W'(pg);
    o.sect_mask = smask;
    o.t = IDN_T_W'(t);
    o.tag[0] = new_tag();
    o.tag[1] = pmask == 2'b11 ? new_tag() : o.tag[0];
    r = new(next_id++, o);
    return r;
  endfunction

  // Sectors of the planes in pmask, all or a random non-empty subset per plane.
  static function idn_pkg::idn_smask_t smask_of(logic [1:0] pmask, bit random_subset);
    idn_pkg::idn_smask_t m = '0;
    for (int p = 0; p < 2; p++) begin
      if (!pmask[p]) continue;
      for (int i = 0; i < SPP; i++) m[IDN_SPP_MAX*p+i] = random_subset ? $urandom_range(1) : 1'b1;
      if (random_subset && m[IDN_SPP_MAX*p+:IDN_SPP_MAX] == '0)
        m[IDN_SPP_MAX*p+$urandom_range(SPP-1)] = 1'b1;
    end
    return m;
  endfunction

  function idn_chan_op_rec mk_read(int unsigned d, logic [1:0] pmask, int unsigned blk,
                                   int unsigned pg, idn_pkg::idn_smask_t smask,
                                   int unsigned t = CFG.T_MAX);
    return mk(IDN_NOP_READ, d, pmask, blk, pg, smask, t);
  endfunction

  // A program with random area bytes in each selected sector.
  function idn_chan_op_rec mk_prog(int unsigned d, logic [1:0] pmask, int unsigned blk,
                                   int unsigned pg, idn_pkg::idn_smask_t smask,
                                   int unsigned t = CFG.T_MAX);
    idn_chan_op_rec r = mk(IDN_NOP_PROGRAM, d, pmask, blk, pg, smask, t);
    for (int k = 0; k < r.nsect; k++) begin
      idn_nand_page a = new(idn_area_bytes(CFG, t));
      foreach (a.b[i]) a.b[i] = 8'($urandom);
      r.area.push_back(a);
    end
    return r;
  endfunction

  // Fill one plane's page of a die with random bytes through the back door.
  function void fill_page(int unsigned d, int unsigned blk, int unsigned pl, int unsigned pg);
    for (int unsigned c = 0; c < PAGE_SIZE; c++) env.phy.die[d].poke(blk, pl, pg, c, 8'($urandom));
  endfunction

  // Whether the PHY model's bus log shows a read start of die b between two data-out bursts
  // of die a: a data-out burst of die a, then only die b's cycles from its 00h to its 30h
  // (or 31h), then die a's column change (opcode cc first, E0h last) and a data-out burst
  // of die a, all from log position from on. Returns the log position of the resumed
  // burst, or -1.
  function int insert_seen(int a, int b, logic [7:0] cc, int from = 0);
    idn_nand_phy::blog_t lg[$] = env.phy.blog;
    logic [7:0] c00 = ctl.opt[IDN_OPT_READ_1].code;
    logic [7:0] c30 = ctl.opt[IDN_OPT_READ_2].code;
    logic [7:0] c31 = ctl.opt[IDN_OPT_CACHE_SEQ].code;
    logic [7:0] ce0 = ctl.opt[IDN_OPT_CHG_COL_2].code;
    for (int i = from; i < lg.size(); i++) begin
      int j, k, m;
      if (!(lg[i].dout && lg[i].die == a)) continue;
      j = i + 1;
      if (j >= lg.size() || lg[j].die != b || lg[j].dout || lg[j].code != c00) continue;
      k = j;
      while (k < lg.size() && lg[k].die == b && !lg[k].dout &&
             lg[k].code != c30 && lg[k].code != c31)
      k++;
      if (k >= lg.size() || lg[k].die != b || lg[k].dout) continue;
      m = k + 1;
      if (m >= lg.size() || lg[m].die != a || lg[m].dout || lg[m].code != cc) continue;
      m++;
      if (m + 1 >= lg.size() || lg[m].die != a || lg[m].code != ce0 || lg[m].dout) continue;
      m++;
      if (lg[m].die == a && lg[m].dout) return m;
    end
    return -1;
  endfunction

  virtual task body();
  endtask
endclass
