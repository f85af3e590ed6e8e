// idn_test_erase_hot: an erase of a die is issued while programs of that die keep coming
// (scheduler chapter, Liveness: every queue entry is issued). Channel 1, die 0; die tPROG
// 800, tBERS 4,000; page 0 of blocks 720 and 721 programmed first. Ring 0 keeps NPG
// single-plane two-sector programs (t = 5) of the die in flight, pages in order over blocks
// 700 to 703 (program k: block 700 + k mod 4, page k / 4), each posted again when one
// completes; 3,000 cycles later ring 2 posts an erase of block 720 (plane 0). +cache=0 clears
// the enable of the CACHE_PROG opcode entry (registers chapter, opcode table), so every
// program ends with 10h; +cache=1 keeps its reset value, so programs of the die form cache
// chains (15h). Bound: the chapter lets at most ten operations go before a ready operation
// that is no read on its die (Dispatch, rule 5: the die's turn after eight, the one being
// built and the cache follower it owes); this test holds the programs before a ready erase
// to the same ten, plus the die's running and pending operations in the sequencer when the
// erase becomes eligible and up to four programs started during the erase's ring fetch and
// insert: at most P_MAX = 16 program starts (80h) to the die from the erase's posting to its
// 60h. A program costs its data input (about 300 cycles for two sectors), tPROG and the
// first poll at tPROG / 2 plus the poll interval, about 1,300 cycles, so the 60h must come
// within E60_MAX = 25,000 cycles of the posting and the erase complete within E_MAX =
// E60_MAX + 3 x tBERS. Programs must go on: at least AFT_MIN completed in the AFT_WIN cycles
// after the erase. The 60h is taken from the die model's command log; the stimulus is
// checked too (+cache=0: no 15h to the die, +cache=1: at least one). Then the programs stop,
// page 0 of block 720 reads back erased and that of block 721 with its data (scoreboard and
// reference model, which also checks every programmed page on the die). +prog_die=N sends
// the programs to die N instead (a control form, in no test list: the erase's die is idle).
class idn_test_erase_hot extends idn_test_base;
  localparam int unsigned NPG = 3;
  localparam int unsigned BLK_P0 = 700;
  localparam int unsigned NBLK_P = 4;
  localparam int unsigned BLK_E = 720;
  localparam int unsigned BLK_K = 721;
  localparam int unsigned TT = 5;
  localparam longint T_BERS = 4000;
  localparam longint E_DLY = 3000;
  localparam int unsigned P_MAX = 16;
  localparam longint E60_MAX = 25000;
  localparam longint E_MAX = E60_MAX + 3 * T_BERS;
  localparam longint E_WIN = 100000;
  localparam longint AFT_WIN = 10000;
  localparam int unsigned AFT_MIN = 3;
  localparam logic [31:0] SMASK = 32'h0000_0003;
  bit stop;
  int unsigned n_pg;
  int unsigned n_live;
  int unsigned k_next;
  int unsigned die;
  int unsigned pdie;  // die of the programs

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.set_watchdog(1_000_000);
  endfunction

  task writer(int unsigned j);
    int unsigned k;
    idn_cmd p;
    while (!stop) begin
      k = k_next;
      k_next++;
      p = mk(IDN_OPC_PROGRAM, pdie, 2'b01, BLK_P0 + k % NBLK_P, k / NBLK_P, SMASK, TT);
      env.fw.submit(p, 0);
      wait_done(p, 300000);
      n_pg++;
    end
    n_live--;
  endtask

  task body();
    idn_nand_pkg::idn_nand_die d;
    idn_pkg::idn_ctl_t ctl;
    idn_cmd w, e;
    int unsigned cache = 0;
    longint t0, t60, lat;
    int unsigned pg0, pg_e, n80, n15, pg_aft0;
    logic [7:0] op_e1, op_p1, op_cp;
    string cmode;
    void'($value$plusargs("cache=%d", cache));
    if (cache != 0) cmode = "on";
    else cmode = "off";
    die  = 1 * DPC;
    pdie = die;
    void'($value$plusargs("prog_die=%d", pdie));
    d = env.refm.die[die];
    fast_nand(400, 800, T_BERS);
    if (cache == 0) begin
      env.regs.write(idn_reg_model::OPT0 + 16'(4 * IDN_OPT_CACHE_PROG), {23'd0, 1'b0, 8'h15});
      env.sync_ctl();
    end
    ctl = env.regs.ctl();
    op_e1 = ctl.opt[IDN_OPT_ERASE_1].code;
    op_p1 = ctl.opt[IDN_OPT_PROG_1].code;
    op_cp = ctl.opt[IDN_OPT_CACHE_PROG].code;
    w = mk(IDN_OPC_PROGRAM, die, 2'b01, BLK_E, 0, '0, TT);
    do_cmd(w, 0);
    w = mk(IDN_OPC_PROGRAM, die, 2'b01, BLK_K, 0, '0, TT);
    do_cmd(w, 0);
    stop   = 0;
    n_live = NPG;
    k_next = 0;
    for (int k = 0; k < NPG; k++) begin
      automatic int unsigned kk = k;
      fork
        writer(kk);
      join_none
    end
    env.wait_core(E_DLY);
    pg0 = n_pg;
    e   = mk(IDN_OPC_ERASE, die, 2'b01, BLK_E, 0, '0, TT);
    env.fw.submit(e, 2);
    t0 = env.evif.ccyc;
    while (!e.done && env.evif.ccyc - t0 < E_WIN) @(negedge env.evif.clk_core);
    pg_e = n_pg - pg0;
    t60  = idn_nand_ops::first_op(d, op_e1, t0);
    n80  = idn_nand_ops::n_op(d, op_p1, t0, t60 >= 0 ? t60 : env.evif.ccyc);
    n15  = idn_nand_ops::n_op(d, op_cp, t0, env.evif.ccyc);
    lat  = e.done ? e.cpl_cyc - e.submit_cyc : -1;
    idn_env_log::info("test", $sformatf(
                      "erase (tag %0d, cache programs %s): 60h %s, %s; %0d programs %s",
                      e.tag,
                      cmode,
                      t60 >= 0 ? $sformatf(
                          "%0d cycles after its posting", t60 - t0
                      ) : "never",
                      e.done ? $sformatf(
                          "completed after %0d cycles", lat
                      ) : "not completed",
                      pg_e,
                      $sformatf(
                          "completed meanwhile, %0d program starts before the 60h", n80
                      )
                      ));
    if (t60 < 0)
      idn_env_log::err("test", $sformatf(
                       "no %02Xh to the die in %0d cycles of the erase's posting, %0d programs %s",
                       op_e1,
                       E_WIN,
                       pg_e,
                       "completed meanwhile"
                       ));
    else if (t60 - t0 > E60_MAX || n80 > P_MAX)
      idn_env_log::err("test", $sformatf(
                       "erase's %02Xh %0d cycles after its posting after %0d program starts %s",
                       op_e1,
                       t60 - t0,
                       n80,
                       $sformatf(
                           "(bounds %0d cycles, %0d programs)", E60_MAX, P_MAX
                       )
                       ));
    if (!e.done || lat > E_MAX)
      idn_env_log::err("test", $sformatf(
                       "erase %s, bound %0d cycles",
                       e.done ? $sformatf(
                           "completed after %0d cycles", lat
                       ) : "not completed",
                       E_MAX
                       ));
    if (cache == 0 && n15 != 0)
      idn_env_log::err("test", $sformatf(
                       "%0d cache programs (%02Xh) with the entry disabled", n15, op_cp));
    if (cache != 0 && n15 == 0)
      idn_env_log::err(
          "test", $sformatf(
          "no cache program (%02Xh) on the die: the cache form was not exercised", op_cp));
    pg_aft0 = n_pg;
    env.wait_core(AFT_WIN);
    idn_env_log::info(
        "test", $sformatf(
        "%0d programs completed in the %0d cycles after the erase", n_pg - pg_aft0, AFT_WIN));
    if (n_pg - pg_aft0 < AFT_MIN)
      idn_env_log::err("test", $sformatf(
                       "programs after the erase: %0d in %0d cycles, at least %0d",
                       n_pg - pg_aft0,
                       AFT_WIN,
                       AFT_MIN
                       ));
    stop = 1;
    wait_done(e, 300000);
    wait (n_live == 0);
    w = mk(IDN_OPC_READ, die, 2'b01, BLK_E, 0, '0, TT);
    do_cmd(w, 1);
    w = mk(IDN_OPC_READ, die, 2'b01, BLK_K, 0, '0, TT);
    do_cmd(w, 1);
  endtask
endclass
