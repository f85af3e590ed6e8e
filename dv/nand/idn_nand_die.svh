// idn_nand_die: behavioural model of one ONFI NAND die (one LUN, two planes).
// The PHY model calls cmd(), addr(), din() and dout() for the bus events of this die and
// tick() once per core cycle. Opcodes come from a copy of the controller's opcode table
// (reset values of the specification, suspend and resume set by the test), the row address
// is decoded with the page bits PB of ADDR_FMT: row = (block << (PB+1)) | (plane << PB) | page.
// Commands: reset, read ID, read status and read status enhanced, page read, two-plane read,
// sequential and random cache read, cache read end, change read column and its enhanced
// form, page program, two-plane program, cache program, change write column (85h with two
// column cycles inside a program's data input: the next bytes go to the new column of the
// plane last addressed, the bytes already input are kept), block erase (one or two
// planes), set and get features, suspend and resume of a program or erase. Each plane has
// a page register (array side) and a cache register (bus side). Busy times are in core
// cycles.
// Status of programs (ONFI read status): RDY is the die ready for a command (cache
// register free), ARDY the array idle as well. FAIL is the result of the last program
// (the page last moved into the page register) and is valid only with ARDY set: while the
// array still programs a cache page (RDY set, ARDY clear) the model reads FAIL as 1, so a
// controller that takes a page's result from such a read reports a failure. FAILC is the
// result of the program issued before the last one, taken when the last page moves from
// the cache register into the page register (the earlier page has then finished): it is
// valid with RDY set after a cache program (15h) and after the program (10h) that ends a
// cache chain; after a program that follows no cache program, and after an erase, it is 0.
// Two-plane programs keep FAIL and FAILC per plane; 70h reports their OR, 78h the
// addressed plane's.
// Checks: commands only when ready (except status, reset and suspend), address cycle
// counts (2 column + 3 row), sequence order, data output only in an output mode.
// Injection: bit errors per page position (tied to the read level), program or erase
// status failure per plane or per page, and a hang (the die stays busy until a reset): of
// the next read, program, erase or features operation, or (hang_plane) at the next
// two-plane queue command (32h, 11h), after which R/B# stays low until a reset.
class idn_nand_die;
  typedef enum int {
    P_NONE,
    P_READ,
    P_CHGCOL,
    P_CHGCOL_EN,
    P_PROG,
    P_ERASE,
    P_ID,
    P_SETF,
    P_GETF,
    P_STATEN
  } pend_e;
  typedef enum int {
    O_NONE,
    O_STATUS,
    O_DATA,
    O_ID,
    O_FEAT
  } out_e;
  typedef enum int {
    A_NONE,
    A_READ,
    A_PROG,
    A_ERASE,
    A_FEAT,
    A_RESET
  } arr_e;
  typedef enum int {
    X_NONE,
    X_READ,        // start an array read of the queued planes
    X_CACHE_READ,  // cache <- page register of the previous read, start the next read
    X_CACHE_END,   // cache <- page register, no further read
    X_PROG,        // page <- cache register, start programming
    X_ERASE,
    X_FEAT_SET,
    X_FEAT_GET
  } xfer_e;
  typedef struct {
    int unsigned block;
    int unsigned page;
    int unsigned plane;
    int unsigned col;
  } paddr_t;

  // Identity, geometry, busy times (core cycles)
  string name;
  int unsigned idx;
  int unsigned gdie;  // global die index, used in ID bytes
  int unsigned page_size;
  longint t_r = 4000;
  longint t_prog = 12000;
  longint t_bers = 40000;
  longint t_rst = 1000;
  longint t_feat = 400;
  longint t_rcbsy = 20;  // cache read: busy until the cache register holds the page
  longint t_cbsy = 20;  // cache program: busy until the cache register is free again
  longint t_dbsy = 0;  // after a two-plane queue command (32h, 11h)
  longint t_susp = 40;  // suspend latency
  bit check_overwrite = 1'b1;  // programming a programmed page is an error

  // Settings programmed by the test (copies of the controller's registers)
  idn_pkg::idn_opt_entry_t opt[IDN_OPT_NUM];
  int unsigned pb = 8;
  logic [7:0] id_bytes[int][$];
  logic [31:0] feat[int];

  // Array and registers
  idn_nand_page mem[longint];
  idn_nand_flip flips[longint][$];
  byte unsigned page_reg[2][];
  byte unsigned cache_reg[2][];

  // Injection
  int unsigned fail_prog[2];  // next N programs of the plane report FAIL
  bit fail_prog_at[longint];  // the program of this page (key()) reports FAIL, once
  int unsigned fail_erase[2];
  bit hang_read, hang_prog, hang_erase, hang_feat;  // next operation of the kind never ends
  bit hang_plane;  // the next 32h or 11h leaves the die busy until a reset

  // Command decoding state
  pend_e pend;
  int unsigned nadr;
  int unsigned nadr_need;
  logic [7:0] abuf[$];
  paddr_t q_planes[$];  // planes queued by 32h, 11h or a first 60h
  out_e out_mode;
  out_e out_prev;  // output mode before a status read, restored by 00h alone
  int stat_plane;  // -1: status of all planes (70h)
  int unsigned sel_plane, col, out_idx;
  int unsigned id_addr, feat_addr_q;
  logic [7:0] feat_buf[$];
  paddr_t prog_tgt;
  int unsigned din_col;
  int unsigned wcol_n;  // column cycles of a change write column still expected
  logic [7:0] wcol_lo;

  // Busy state. RDY = !io_busy; ARDY = !io_busy && !arr_busy.
  bit arr_busy;
  arr_e arr_kind;
  longint arr_end;  // -1: never (hang)
  paddr_t arr_planes[$];
  byte unsigned arr_data[2][];  // data of the program in progress, per plane
  bit prev_cache;  // the last program moved into the page register was a cache program
  bit io_busy, io_wait_arr, io_tied;
  longint io_end, io_extra;
  xfer_e pend_x;
  paddr_t x_planes[$];
  paddr_t last_rd[$];  // planes of the last array read (sequential cache read, cache end)
  bit cache_mode;
  bit fail_pl[2], fail_pl_prev[2];
  bit susp_pend, suspended;
  longint susp_at, susp_left;
  arr_e susp_kind;
  paddr_t susp_planes[$];
  byte unsigned susp_data[2][];
  longint now;

  // Statistics
  int unsigned n_reset, n_cmd, n_dout_data, n_dout_status, n_prog, n_erase, n_read;
  int unsigned n_susp, n_resume;
  longint t_reset;  // cycle of the last reset command
  longint t_confirm;  // cycle of the last command that started an array operation
  int unsigned n_dout_overlap;  // data-out bytes while the array reads (cache read)
  int unsigned n_din_overlap;  // data-in bytes while the array programs (cache program)
  int unsigned n_din_prog;  // data-in bytes of programs
  int unsigned n_wcol;  // change write column commands

  // Test hooks: the command log (every command cycle in bus order with its core cycle and
  // whether the die was busy) and the feature log (every set features that took effect:
  // address and the four parameter bytes). Kept up to log_max entries (the oldest dropped);
  // tests read and clear them.
  typedef struct {
    longint     cyc;
    logic [7:0] op;
    bit         busy;  // the die was not ready (RDY low) when the command came
  } cmd_log_t;
  typedef struct {
    longint      cyc;
    logic [7:0]  addr;
    logic [31:0] val;
  } feat_log_t;
  cmd_log_t cmd_log[$];
  feat_log_t feat_log[$];
  int unsigned log_max = 4096;

  function new(string name, int unsigned idx, int unsigned gdie, int unsigned page_size);
    this.name      = name;
    this.idx       = idx;
    this.gdie      = gdie;
    this.page_size = page_size;
    for (int i = 0; i < IDN_OPT_NUM; i++) opt[i] = idn_pkg::idn_opt_reset_value(idn_opt_e'(i));
    for (int p = 0; p < 2; p++) begin
      page_reg[p]  = new[page_size];
      cache_reg[p] = new[page_size];
      foreach (page_reg[p][i]) page_reg[p][i] = 8'hFF;
      foreach (cache_reg[p][i]) cache_reg[p][i] = 8'hFF;
    end
    id_bytes[8'h00] = '{8'h2C, 8'hA4, 8'(8'h60 + gdie), 8'h32, 8'hAA, 8'h55, 8'h01, 8'h02};
    id_bytes[8'h20] = '{8'h4F, 8'h4E, 8'h46, 8'h49, 8'h00, 8'h00, 8'h00, 8'h00};
    power_on();
  endfunction

  function void power_on();
    pend = P_NONE;
    nadr = 0;
    abuf.delete();
    q_planes.delete();
    out_mode = O_NONE;
    out_prev = O_NONE;
    stat_plane = -1;
    sel_plane = 0;
    col = 0;
    arr_busy = 0;
    arr_kind = A_NONE;
    io_busy = 0;
    io_wait_arr = 0;
    io_tied = 0;
    pend_x = X_NONE;
    cache_mode = 0;
    fail_pl = '{0, 0};
    fail_pl_prev = '{0, 0};
    prev_cache = 0;
    wcol_n = 0;
    susp_pend = 0;
    suspended = 0;
    hang_read = 0;
    hang_prog = 0;
    hang_erase = 0;
    hang_feat = 0;
    hang_plane = 0;
  endfunction

  function void err(string msg);
    idn_nand_log::err(name, msg);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Test access
  // ---------------------------------------------------------------------------------------
  function void set_ctl(idn_pkg::idn_ctl_t ctl);
    for (int i = 0; i < IDN_OPT_NUM; i++) opt[i] = ctl.opt[i];
    pb = ctl.page_bits;
  endfunction

  static function longint key(int unsigned block, int unsigned plane, int unsigned page);
    return (longint'(block) << 20) | (longint'(plane) << 16) | longint'(page);
  endfunction

  function logic [31:0] read_level();
    if (!opt[IDN_OPT_RETRY_FADDR].en) return '0;
    if (!feat.exists(int'(opt[IDN_OPT_RETRY_FADDR].code))) return '0;
    return feat[int'(opt[IDN_OPT_RETRY_FADDR].code)];
  endfunction

  // Stored byte as programmed (no bit errors).
  function byte unsigned peek(int unsigned block, int unsigned plane, int unsigned page,
                              int unsigned c);
    longint k = key(block, plane, page);
    if (!mem.exists(k)) return 8'hFF;
    return mem[k].b[c];
  endfunction

  // Bytes as a read at the current read level returns them (bit errors applied).
  function void sense(int unsigned block, int unsigned plane, int unsigned page,
                      ref byte unsigned d[]);
    longint k = key(block, plane, page);
    logic [31:0] lvl = read_level();
    d = new[page_size];
    if (mem.exists(k)) foreach (d[i]) d[i] = mem[k].b[i];
    else foreach (d[i]) d[i] = 8'hFF;
    if (flips.exists(k)) begin
      foreach (flips[k][j]) begin
        if (!(flips[k][j].has_clear && flips[k][j].clear_level == lvl))
          d[flips[k][j].col][flips[k][j].bit_idx] = ~d[flips[k][j].col][flips[k][j].bit_idx];
      end
    end
  endfunction

  function void poke(int unsigned block, int unsigned plane, int unsigned page, int unsigned c,
                     byte unsigned v);
    longint k = key(block, plane, page);
    if (!mem.exists(k)) mem[k] = new(page_size);
    mem[k].b[c] = v;
  endfunction

  function bit page_erased(int unsigned block, int unsigned plane, int unsigned page);
    return !mem.exists(key(block, plane, page));
  endfunction

  function void inject_flip(int unsigned block, int unsigned plane, int unsigned page,
                            int unsigned c, int unsigned bit_idx, bit has_clear = 1'b0,
                            logic [31:0] clear_level = '0);
    idn_nand_flip f = new(c, bit_idx, has_clear, clear_level);
    flips[key(block, plane, page)].push_back(f);
  endfunction

  function void clear_flips();
    flips.delete();
  endfunction

  function bit ready();
    return !io_busy;
  endfunction

  function bit array_ready();
    return !io_busy && !arr_busy;
  endfunction

  function logic [7:0] status(int plane);
    logic [7:0] s;
    s = '0;
    s[IDN_NST_WP_N] = 1'b1;
    s[IDN_NST_RDY] = !io_busy;
    s[IDN_NST_ARDY] = !io_busy && !arr_busy;
    s[IDN_NST_CSP] = suspended;
    if (plane < 0) begin
      s[IDN_NST_FAIL]  = fail_pl[0] | fail_pl[1];
      s[IDN_NST_FAILC] = fail_pl_prev[0] | fail_pl_prev[1];
    end else begin
      s[IDN_NST_FAIL]  = fail_pl[plane];
      s[IDN_NST_FAILC] = fail_pl_prev[plane];
    end
    // FAIL is not valid while a cache page is still programmed.
    if (!io_busy && arr_busy && arr_kind == A_PROG) s[IDN_NST_FAIL] = 1'b1;
    return s;
  endfunction

  function logic [31:0] id_word(int unsigned a);
    logic [31:0] w;
    w = '0;
    if (id_bytes.exists(int'(a))) for (int i = 0; i < 4; i++) w[8*i+:8] = id_bytes[int'(a)][i];
    return w;
  endfunction

  function logic [31:0] feature(int unsigned a);
    return feat.exists(int'(a)) ? feat[int'(a)] : 32'h0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Decoding helpers
  // ---------------------------------------------------------------------------------------
  function bit is_op(logic [7:0] c, idn_opt_e o);
    return opt[o].en && opt[o].code == c;
  endfunction

  function paddr_t dec_row(int unsigned first);  // abuf[first..first+2] = row, low byte first
    paddr_t a;
    int unsigned row;
    row = {abuf[first+2], abuf[first+1], abuf[first]};
    a.page = row & ((1 << pb) - 1);
    a.plane = (row >> pb) & 1;
    a.block = row >> (pb + 1);
    a.col = 0;
    return a;
  endfunction

  function paddr_t dec_full();  // two column cycles and three row cycles
    paddr_t a;
    a = dec_row(2);
    a.col = {abuf[1], abuf[0]};
    if (a.col >= page_size) err($sformatf("column %0d beyond the page", a.col));
    return a;
  endfunction

  function void start_pend(pend_e p, int unsigned n);
    pend = p;
    nadr = 0;
    nadr_need = n;
    abuf.delete();
  endfunction

  // A new command may not cut an address or data-in sequence (00h with no address yet is
  // the return to data output and may be followed by any command).
  function void chk_no_pend(logic [7:0] c);
    if (pend != P_NONE && !(pend == P_READ && nadr == 0))
      err($sformatf(
          "command %02Xh cuts the sequence of %s (%0d address cycles)", c, pend.name(), nadr));
    if (pend == P_READ && nadr == 0) pend = P_NONE;
  endfunction

  function bit pend_full(pend_e p, logic [7:0] c);
    if (pend != p) begin
      err($sformatf("confirm %02Xh without its first command (pending %s)", c, pend.name()));
      return 0;
    end
    if (nadr != nadr_need) begin
      err($sformatf("confirm %02Xh after %0d address cycles, %0d expected", c, nadr, nadr_need));
      return 0;
    end
    if (wcol_n != 0) begin
      err($sformatf("confirm %02Xh inside the column cycles of a change write column", c));
      return 0;
    end
    return 1;
  endfunction

  function void chk_planes(string what);  // queued planes plus the last: distinct, same page
    for (int i = 0; i < q_planes.size(); i++)
    for (int j = i + 1; j < q_planes.size(); j++) begin
      if (q_planes[i].plane == q_planes[j].plane)
        err($sformatf("%s: plane %0d addressed twice", what, q_planes[i].plane));
      if (q_planes[i].page != q_planes[j].page && what != "erase")
        err($sformatf(
            "%s: two-plane pages differ (%0d, %0d)", what, q_planes[i].page, q_planes[j].page));
    end
  endfunction

  // Busy time after a two-plane queue command (32h, 11h): t_dbsy, or until a reset when
  // hang_plane is set.
  function void plane_busy();
    if (hang_plane) begin
      hang_plane = 0;
      io_busy = 1;
      io_wait_arr = 0;
      io_end = 64'h7FFF_FFFF_FFFF_FFFF;
    end else if (t_dbsy > 0) begin
      io_busy = 1;
      io_wait_arr = 0;
      io_end = now + t_dbsy;
    end
  endfunction

  function void io_start(xfer_e x, bit tied, longint extra);
    t_confirm = now;
    io_busy = 1;
    io_wait_arr = 1;
    io_tied = tied;
    io_extra = extra;
    pend_x = x;
    x_planes = q_planes;
    q_planes.delete();
  endfunction

  function void arr_start(arr_e k, longint dur, bit hang);
    arr_busy = 1;
    arr_kind = k;
    arr_end = hang ? -1 : now + dur;
    arr_planes = x_planes;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Bus events
  // ---------------------------------------------------------------------------------------
  function void cmd(logic [7:0] c, longint cyc);
    paddr_t a;
    now = cyc;
    n_cmd++;
    begin
      cmd_log_t e;
      e.cyc  = cyc;
      e.op   = c;
      e.busy = io_busy;
      cmd_log.push_back(e);
      if (cmd_log.size() > log_max) void'(cmd_log.pop_front());
    end
    if (is_op(c, IDN_OPT_RESET)) begin
      do_reset();
      return;
    end
    if (is_op(c, IDN_OPT_READ_STATUS)) begin
      chk_no_pend(c);
      if (out_mode != O_STATUS) out_prev = out_mode;
      out_mode   = O_STATUS;
      stat_plane = -1;
      return;
    end
    if (is_op(c, IDN_OPT_READ_STAT_EN)) begin
      chk_no_pend(c);
      start_pend(P_STATEN, 3);
      return;
    end
    if (is_op(c, IDN_OPT_SUSPEND)) begin
      chk_no_pend(c);
      do_suspend();
      return;
    end
    // Every other command needs RDY.
    if (io_busy) err($sformatf("command %02Xh while busy", c));
    if (is_op(c, IDN_OPT_RESUME)) begin
      chk_no_pend(c);
      do_resume();
    end else if (is_op(c, IDN_OPT_READ_1)) begin
      chk_no_pend(c);
      start_pend(P_READ, 5);
    end else if (is_op(c, IDN_OPT_READ_2)) begin
      if (!pend_full(P_READ, c)) return;
      if (arr_busy) err("page read while the array is busy");
      if (cache_mode) cache_mode = 0;
      a = dec_full();
      q_planes.push_back(a);
      chk_planes("read");
      sel_plane = a.plane;
      col = a.col;
      out_mode = O_DATA;
      pend = P_NONE;
      io_start(X_READ, 1'b1, 0);
    end else if (is_op(c, IDN_OPT_READ_2PLANE)) begin
      if (!pend_full(P_READ, c)) return;
      q_planes.push_back(dec_full());
      pend = P_NONE;
      plane_busy();
    end else if (is_op(c, IDN_OPT_CACHE_SEQ)) begin
      if (pend == P_READ && nadr == nadr_need) begin  // random cache read
        a = dec_full();
        q_planes.push_back(a);
        chk_planes("cache read");
      end else begin  // sequential cache read: next page of the last read
        if (pend == P_READ && nadr != 0) err("cache read after a partial address");
        if (q_planes.size() != 0) err("sequential cache read after a two-plane queue command");
        q_planes.delete();
        foreach (last_rd[i]) begin
          a = last_rd[i];
          a.page++;
          q_planes.push_back(a);
        end
      end
      if (last_rd.size() == 0) err("cache read without a previous page read");
      pend = P_NONE;
      cache_mode = 1;
      out_mode = O_DATA;
      col = 0;
      io_start(X_CACHE_READ, 1'b0, t_rcbsy);
    end else if (is_op(c, IDN_OPT_CACHE_END)) begin
      chk_no_pend(c);
      if (!cache_mode) err("cache read end outside a cache read");
      cache_mode = 0;
      out_mode = O_DATA;
      col = 0;
      io_start(X_CACHE_END, 1'b0, t_rcbsy);
    end else if (is_op(c, IDN_OPT_CHG_COL_1)) begin
      chk_no_pend(c);
      start_pend(P_CHGCOL, 2);
    end else if (is_op(c, IDN_OPT_CHG_COL_EN)) begin
      chk_no_pend(c);
      start_pend(P_CHGCOL_EN, 5);
    end else if (is_op(c, IDN_OPT_CHG_COL_2)) begin
      if (pend == P_CHGCOL && nadr == 2) begin
        col = {abuf[1], abuf[0]};
      end else if (pend == P_CHGCOL_EN && nadr == 5) begin
        a = dec_full();
        sel_plane = a.plane;
        col = a.col;
      end else begin
        err($sformatf(
            "change column confirm %02Xh out of sequence (%s, %0d cycles)", c, pend.name(), nadr));
      end
      if (col >= page_size) err($sformatf("change column to %0d beyond the page", col));
      out_mode = O_DATA;
      pend = P_NONE;
    end else if (is_op(c, IDN_OPT_CHG_WCOL)) begin
      // Change write column: only inside a program's data input; two column cycles follow.
      if (pend != P_PROG || nadr != nadr_need || wcol_n != 0)
        err($sformatf(
            "change write column %02Xh outside a program's data input (%s, %0d cycles)",
            c,
            pend.name(),
            nadr
            ));
      else wcol_n = 2;
      n_wcol++;
    end else if (is_op(c, IDN_OPT_PROG_1)) begin
      chk_no_pend(c);
      if (suspended) err("program while a program or erase is suspended");
      start_pend(P_PROG, 5);
    end else if (is_op(
            c, IDN_OPT_PROG_2
        ) || is_op(
            c, IDN_OPT_CACHE_PROG
        ) || is_op(
            c, IDN_OPT_PROG_2PLANE
        )) begin
      if (!pend_full(P_PROG, c)) return;
      q_planes.push_back(prog_tgt);
      pend = P_NONE;
      if (is_op(c, IDN_OPT_PROG_2PLANE)) begin
        plane_busy();
      end else begin
        chk_planes("program");
        if (is_op(c, IDN_OPT_PROG_2)) io_start(X_PROG, 1'b1, 0);
        else io_start(X_PROG, 1'b0, t_cbsy);
      end
    end else if (is_op(c, IDN_OPT_ERASE_1)) begin
      if (pend == P_ERASE && nadr == 3) q_planes.push_back(dec_row(0));
      else chk_no_pend(c);
      if (suspended) err("erase while a program or erase is suspended");
      start_pend(P_ERASE, 3);
    end else if (is_op(c, IDN_OPT_ERASE_2)) begin
      if (!pend_full(P_ERASE, c)) return;
      if (arr_busy) err("erase while the array is busy");
      q_planes.push_back(dec_row(0));
      chk_planes("erase");
      pend = P_NONE;
      io_start(X_ERASE, 1'b1, 0);
    end else if (is_op(c, IDN_OPT_SET_FEAT)) begin
      chk_no_pend(c);
      if (arr_busy) err("set features while the array is busy");
      start_pend(P_SETF, 1);
    end else if (is_op(c, IDN_OPT_GET_FEAT)) begin
      chk_no_pend(c);
      if (arr_busy) err("get features while the array is busy");
      start_pend(P_GETF, 1);
    end else if (is_op(c, IDN_OPT_READ_ID)) begin
      chk_no_pend(c);
      start_pend(P_ID, 1);
    end else begin
      err($sformatf("unknown command %02Xh", c));
    end
  endfunction

  function void addr(logic [7:0] a, longint cyc);
    paddr_t p;
    now = cyc;
    if (pend == P_NONE) begin
      err($sformatf("address cycle %02Xh with no command", a));
      return;
    end
    if (wcol_n != 0) begin  // column of a change write column, low byte first
      wcol_n--;
      if (wcol_n == 1) begin
        wcol_lo = a;
      end else begin
        din_col = {a, wcol_lo};
        if (din_col >= page_size)
          err($sformatf("change write column to %0d beyond the page", din_col));
      end
      return;
    end
    if (nadr >= nadr_need) begin
      err($sformatf("address cycle %0d of %s, %0d expected", nadr + 1, pend.name(), nadr_need));
      return;
    end
    abuf.push_back(a);
    nadr++;
    if (nadr != nadr_need) return;
    case (pend)
      P_STATEN: begin
        p = dec_row(0);
        if (out_mode != O_STATUS) out_prev = out_mode;
        out_mode = O_STATUS;
        stat_plane = p.plane;
        pend = P_NONE;
      end
      P_ID: begin
        out_mode = O_ID;
        id_addr = a;
        out_idx = 0;
        pend = P_NONE;
      end
      P_GETF: begin
        feat_addr_q = a;
        out_mode = O_FEAT;
        out_idx = 0;
        pend = P_NONE;
        io_start(X_FEAT_GET, 1'b1, 0);
      end
      P_SETF: begin
        feat_addr_q = a;
        feat_buf.delete();
      end
      P_PROG: begin
        prog_tgt = dec_full();
        din_col  = prog_tgt.col;
        // The first command of a program clears the plane's cache register.
        foreach (cache_reg[prog_tgt.plane][i]) cache_reg[prog_tgt.plane][i] = 8'hFF;
      end
      default: ;
    endcase
  endfunction

  function void din(logic [7:0] d, longint cyc);
    now = cyc;
    if (pend == P_PROG && nadr == 5 && wcol_n != 0) begin
      err($sformatf("data-in byte %02Xh inside the column cycles of a change write column", d));
    end else if (pend == P_PROG && nadr == 5) begin
      if (din_col >= page_size) err($sformatf("data-in at column %0d beyond the page", din_col));
      else cache_reg[prog_tgt.plane][din_col] = d;
      din_col++;
      n_din_prog++;
      if (arr_busy && arr_kind == A_PROG) n_din_overlap++;
    end else if (pend == P_SETF && nadr == 1) begin
      feat_buf.push_back(d);
      if (feat_buf.size() == 4) begin
        pend = P_NONE;
        io_start(X_FEAT_SET, 1'b1, 0);
      end
    end else begin
      err($sformatf("data-in byte %02Xh outside a program or set features (%s)", d, pend.name()));
    end
  endfunction

  // One data-out byte. is_data: page data, ID or feature bytes (not status).
  function logic [7:0] dout(longint cyc, output bit is_data);
    logic [7:0] v;
    now = cyc;
    is_data = 1'b0;
    if (pend == P_READ && nadr == 0) begin  // 00h alone: return to data output
      pend = P_NONE;
      if (out_mode == O_STATUS) out_mode = (out_prev == O_NONE) ? O_DATA : out_prev;
      else if (out_mode == O_NONE) out_mode = O_DATA;
    end
    if (pend != P_NONE) err($sformatf("data output during the sequence of %s", pend.name()));
    case (out_mode)
      O_STATUS: begin
        n_dout_status++;
        return status(stat_plane);
      end
      O_DATA: begin
        is_data = 1'b1;
        if (io_busy) err("data output while busy");
        n_dout_data++;
        if (col >= page_size) begin
          err($sformatf("data output at column %0d beyond the page", col));
          return 8'hFF;
        end
        v = cache_reg[sel_plane][col];
        col++;
        if (arr_busy && arr_kind == A_READ) n_dout_overlap++;
        return v;
      end
      O_ID: begin
        is_data = 1'b1;
        v = id_bytes.exists(int'(id_addr)) ? id_bytes[int'(id_addr)][out_idx%8] : 8'h00;
        out_idx++;
        return v;
      end
      O_FEAT: begin
        is_data = 1'b1;
        if (io_busy) err("feature output while busy");
        v = feature(feat_addr_q) >> (8 * (out_idx % 4));
        out_idx++;
        return v;
      end
      default: begin
        err("data output with no output mode");
        return 8'h00;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------------------
  function void do_reset();
    n_reset++;
    t_reset = now;
    pend = P_NONE;
    abuf.delete();
    q_planes.delete();
    cache_mode = 0;
    wcol_n = 0;
    prev_cache = 0;
    susp_pend = 0;
    suspended = 0;
    hang_read = 0;
    hang_prog = 0;
    hang_erase = 0;
    hang_feat = 0;
    hang_plane = 0;
    fail_pl = '{0, 0};
    fail_pl_prev = '{0, 0};
    out_mode = O_NONE;
    arr_busy = 0;  // an operation in progress is abandoned; its page stays as it was
    x_planes.delete();
    io_busy = 1;
    io_wait_arr = 1;
    io_tied = 1;
    io_extra = 0;
    pend_x = X_NONE;
    arr_start(A_RESET, t_rst, 1'b0);
  endfunction

  function void do_suspend();
    if (arr_busy && (arr_kind == A_PROG || arr_kind == A_ERASE) && !suspended && !susp_pend) begin
      susp_pend = 1;
      susp_at = now + t_susp;
      io_busy = 1;
      io_wait_arr = 0;
      io_tied = 0;
      io_end = susp_at;
    end
    // A suspend with nothing to suspend (the operation just ended) is ignored: CSP stays 0.
  endfunction

  function void do_resume();
    if (!suspended) begin
      err("resume with no suspended operation");
      return;
    end
    n_resume++;
    suspended = 0;
    arr_busy = 1;
    arr_kind = susp_kind;
    arr_planes = susp_planes;
    arr_data = susp_data;
    arr_end = (susp_left < 0) ? -1 : now + susp_left;
    io_busy = 1;
    io_wait_arr = 1;
    io_tied = 0;
    io_extra = 0;
    pend_x = X_NONE;
  endfunction

  function void exec_xfer();
    case (pend_x)
      X_READ: begin
        prev_cache = 0;
        last_rd = x_planes;
        arr_start(A_READ, t_r, hang_read);
        hang_read = 0;
      end
      X_CACHE_READ: begin
        foreach (last_rd[i]) cache_reg[last_rd[i].plane] = page_reg[last_rd[i].plane];
        last_rd = x_planes;
        arr_start(A_READ, t_r, hang_read);
        hang_read = 0;
      end
      X_CACHE_END: begin
        foreach (last_rd[i]) cache_reg[last_rd[i].plane] = page_reg[last_rd[i].plane];
      end
      X_PROG: begin
        // The array is idle: the program before this one has finished. FAILC takes its
        // result if it was a cache program; FAIL keeps it until this page finishes.
        fail_pl_prev = prev_cache ? fail_pl : '{0, 0};
        prev_cache   = !io_tied;
        foreach (x_planes[i]) begin
          page_reg[x_planes[i].plane] = cache_reg[x_planes[i].plane];
          arr_data[x_planes[i].plane] = cache_reg[x_planes[i].plane];
        end
        arr_start(A_PROG, t_prog, hang_prog);
        hang_prog = 0;
      end
      X_ERASE: begin
        prev_cache = 0;
        arr_start(A_ERASE, t_bers, hang_erase);
        hang_erase = 0;
      end
      X_FEAT_SET, X_FEAT_GET: begin
        if (pend_x == X_FEAT_SET) begin
          feat_log_t e;
          feat[int'(feat_addr_q)] = {feat_buf[3], feat_buf[2], feat_buf[1], feat_buf[0]};
          e.cyc = now;
          e.addr = 8'(feat_addr_q);
          e.val = feat[int'(feat_addr_q)];
          feat_log.push_back(e);
          if (feat_log.size() > log_max) void'(feat_log.pop_front());
        end
        arr_start(A_FEAT, t_feat, hang_feat);
        hang_feat = 0;
      end
      default: ;
    endcase
  endfunction

  function void finish_array();
    byte unsigned d[];
    longint k;
    arr_busy = 0;
    case (arr_kind)
      A_READ: begin
        n_read++;
        foreach (arr_planes[i]) begin
          sense(arr_planes[i].block, arr_planes[i].plane, arr_planes[i].page, d);
          page_reg[arr_planes[i].plane] = d;
          if (!cache_mode) cache_reg[arr_planes[i].plane] = d;
        end
      end
      A_PROG: begin
        n_prog++;
        // FAIL: the result of this page (FAILC was taken when it entered the page register).
        fail_pl = '{0, 0};
        foreach (arr_planes[i]) begin
          int unsigned p = arr_planes[i].plane;
          k = key(arr_planes[i].block, p, arr_planes[i].page);
          if (fail_prog_at.exists(k)) begin
            fail_prog_at.delete(k);
            fail_pl[p] = 1;
            continue;
          end
          if (fail_prog[p] != 0) begin
            fail_prog[p]--;
            fail_pl[p] = 1;
            continue;
          end
          if (mem.exists(k) && check_overwrite)
            err($sformatf(
                "program of programmed page block %0d plane %0d page %0d",
                arr_planes[i].block,
                p,
                arr_planes[i].page
                ));
          if (!mem.exists(k)) mem[k] = new(page_size);
          foreach (mem[k].b[j]) mem[k].b[j] = mem[k].b[j] & arr_data[p][j];
        end
      end
      A_ERASE: begin
        n_erase++;
        fail_pl_prev = '{0, 0};
        fail_pl = '{0, 0};
        foreach (arr_planes[i]) begin
          int unsigned p = arr_planes[i].plane;
          if (fail_erase[p] != 0) begin
            fail_erase[p]--;
            fail_pl[p] = 1;
            continue;
          end
          for (int unsigned pg = 0; pg < (1 << pb); pg++) begin
            k = key(arr_planes[i].block, p, pg);
            if (mem.exists(k)) mem.delete(k);
            if (flips.exists(k)) flips.delete(k);
          end
        end
      end
      default: ;
    endcase
    arr_kind = A_NONE;
  endfunction

  // Advance the busy timers to cycle cyc.
  function void tick(longint cyc);
    now = cyc;
    if (susp_pend && cyc >= susp_at) begin
      susp_pend = 0;
      if (arr_busy && (arr_kind == A_PROG || arr_kind == A_ERASE)) begin
        n_susp++;
        suspended = 1;
        susp_kind = arr_kind;
        susp_planes = arr_planes;
        susp_data = arr_data;
        susp_left = (arr_end < 0) ? -1 : (arr_end > cyc ? arr_end - cyc : 0);
        arr_busy = 0;
        arr_kind = A_NONE;
      end
      io_busy = 0;
      io_wait_arr = 0;
      return;
    end
    if (susp_pend) return;
    if (arr_busy && arr_end >= 0 && cyc >= arr_end) finish_array();
    if (io_busy && io_wait_arr && !arr_busy) begin
      io_wait_arr = 0;
      if (pend_x != X_NONE) begin
        exec_xfer();
        pend_x = X_NONE;
      end
      if (io_tied && arr_busy) begin
        io_tied = 0;
        io_wait_arr = 1;
        io_extra = 0;
      end else begin
        io_end = cyc + io_extra;
      end
    end
    if (io_busy && !io_wait_arr && cyc >= io_end) io_busy = 0;
  endfunction
endclass
