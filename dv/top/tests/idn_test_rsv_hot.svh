// idn_test_rsv_hot: a two-plane program gets its reservation while reads keep coming
// (scheduler chapter, Liveness: reads do not keep a program from the port; every queue entry
// is issued). Die tR 400, tPROG 800, PROG_QUOTA at its reset value; four dies (boot: every
// die; datacenter: dies 0 and 1 of channels 0 and 1), four one-plane pages of each
// programmed first; rings 1 to 3 then keep NRD one-plane full-page reads (t = 5) of each die
// in flight, each posted again when it completes; 3,000 cycles later ring 0 posts one
// two-plane full-page program (t = 5) to channel 0, die 1. Bound on the reads completed from
// its posting to its completion, from the chapter's rules (boot: 16 slots, so at most four
// reads hold slots at a time):
// * to its reservation: the reads holding slots when it is posted (BUF_SECTORS / SPP, 4) and
//   at most one grant of each read tag in flight before its own (12: a read that completes
//   and is posted again queues behind it), RSV_MAX = 16 (checked on its own, by the first
//   AXI read of its data);
// * from its grant to its issue: its die issues at most ten reads while it is ready
//   (Dispatch, rule 5) and the round-robin read head serves each of the three other dies at
//   most once per read of its die: 40, plus the two reads that hold the slots the program
//   leaves free when it is granted;
// * its data input and tPROG: two more reads;
// so PG_RD_MAX = 60 reads, and the program must complete within PG_WIN cycles: boot 100,000
// (the single 16-bit codec lane alone needs about 1,060 cycles per 4-sector read, so 60
// reads take about 64,000); datacenter 200,000 (two channels carry the reads, a 16 KiB
// page's data output takes 4,096 cycles at a channel's four bytes per core cycle, so the
// 30 reads of a channel take at least 122,880). Then reads must keep completing: at least AFT_MIN in the AFT_WIN
// cycles after it, and at least one of every die (the read head is chosen round-robin among
// the dies that ask, so an asking die waits for at most one grant of each other die, and
// about 19 reads complete in that window). The reads stop and everything drains; the page is
// read back. Data is checked by the scoreboard and the reference model. +pg_planes=1 posts a
// one-plane program instead, which the chapter's three-grant rule already covers, so that
// form checks the same bounds and the reads of every die after it.
class idn_test_rsv_hot extends idn_test_base;
  localparam int unsigned NDIE = 4;
  localparam int unsigned NRD = 3;  // reads in flight per die
  localparam int unsigned NBLK = 4;  // programmed pages per die (blocks BLK0 ..)
  localparam int unsigned BLK0 = 10;
  localparam int unsigned PG_BLK = 30;
  localparam int unsigned TT = 5;
  localparam longint PG_DLY = 3000;
  localparam longint PG_WIN = (CFG.NUM_CH > 2) ? 200000 : 100000;
  localparam int unsigned RSV_MAX = 16;
  localparam int unsigned PG_RD_MAX = 60;
  localparam longint AFT_WIN = 20000;
  localparam int unsigned AFT_MIN = 8;
  bit stop;
  int unsigned n_rd;
  int unsigned n_rd_die[NDIE];
  int unsigned n_live;
  int unsigned dies[NDIE];

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.set_watchdog(1_000_000);
  endfunction

  task reader(int unsigned i, int unsigned k);
    int unsigned n = 0;
    while (!stop) begin
      idn_cmd r = mk(IDN_OPC_READ, dies[i], 2'b01, BLK0 + (k + n) % NBLK, 0, '0, TT);
      env.fw.submit(r, 1 + k);
      wait_done(r, 300000);
      n++;
      n_rd++;
      n_rd_die[i]++;
    end
    n_live--;
  endtask

  // First handshake of the tag's operation of the kind at the channel (what 0), or -1.
  function longint issue_cyc(int unsigned tag, idn_nop_e kind, longint from);
    foreach (idn_unit_probe::chev[j]) begin
      idn_unit_probe::chev_t e = idn_unit_probe::chev[j];
      if (e.what == 0 && e.kind == int'(kind) && e.cyc >= from && (e.tag0 == tag || e.tag1 == tag))
        return e.cyc;
    end
    return -1;
  endfunction

  task body();
    idn_cmd w, p;
    idn_xor_ar_watch aw = new();
    longint t0, t_rsv, t_iss, lat;
    int unsigned rd0, rd_rsv, rd_pg, rd_aft0, die_aft0[NDIE], die0[NDIE];
    bit bad_aft;
    string what;
    int unsigned pg_planes = 2;
    void'($value$plusargs("pg_planes=%d", pg_planes));
    dies = '{0, 1, DPC, DPC + 1};
    fast_nand(400, 800, 4000);
    // Pages the reads find programmed.
    foreach (dies[i])
      for (int b = 0; b < NBLK; b++) begin
        w = mk(IDN_OPC_PROGRAM, dies[i], 2'b01, BLK0 + b, 0, '0, TT);
        env.fw.submit(w, 0);
      end
    env.fw.wait_idle();
    env.mem.lis.push_back(aw);
    stop   = 0;
    n_live = NDIE * NRD;
    foreach (dies[i])
      for (int k = 0; k < NRD; k++) begin
        automatic int unsigned ii = i;
        automatic int unsigned kk = k;
        fork
          reader(ii, kk);
        join_none
      end
    env.wait_core(PG_DLY);
    idn_unit_probe::chev.delete();
    rd0 = n_rd;
    foreach (die0[i]) die0[i] = n_rd_die[i];
    p = mk(IDN_OPC_PROGRAM, 1, pg_planes == 1 ? 2'b01 : 2'b11, PG_BLK, 0, '0, TT);
    env.fw.submit(p, 0);
    aw.watch(p);
    t0 = env.evif.ccyc;
    t_rsv = -1;
    rd_rsv = 0;
    while (!p.done && env.evif.ccyc - t0 < PG_WIN) begin
      @(negedge env.evif.clk_core);
      if (t_rsv < 0 && aw.first_cyc >= 0) begin
        t_rsv  = env.evif.ccyc;
        rd_rsv = n_rd - rd0;
      end
    end
    rd_pg = n_rd - rd0;
    idn_env_log::info("test", $sformatf(
                      "reads completed per die while the program was outstanding: %0d %0d %0d %0d",
                      n_rd_die[0] - die0[0],
                      n_rd_die[1] - die0[1],
                      n_rd_die[2] - die0[2],
                      n_rd_die[3] - die0[3]
                      ));
    t_iss = issue_cyc(p.tag, IDN_NOP_PROGRAM, t0);
    lat   = p.done ? p.cpl_cyc - p.submit_cyc : -1;
    idn_env_log::info("test", $sformatf(
                      "%0d-plane program (tag %0d): data fetch %s, issued %s, %s; %0d reads %s",
                      $countones(
                          p.plane_mask
                      ),
                      p.tag,
                      t_rsv >= 0 ? $sformatf(
                          "%0d cycles after its posting", t_rsv - t0
                      ) : "none",
                      t_iss >= 0 ? $sformatf(
                          "%0d cycles after", t_iss - t0
                      ) : "never",
                      p.done ? $sformatf(
                          "completed after %0d cycles", lat
                      ) : "not completed",
                      rd_pg,
                      "completed meanwhile"
                      ));
    if (t_rsv < 0) what = "not reserved (no data fetch) and not completed";
    else what = "not completed";
    if (!p.done)
      idn_env_log::err("test", $sformatf(
                       "the program %s in %0d cycles while %0d reads completed (bound %0d)",
                       what,
                       PG_WIN,
                       rd_pg,
                       PG_RD_MAX
                       ));
    else if (rd_pg > PG_RD_MAX)
      idn_env_log::err("test", $sformatf(
                       "the program completed after %0d reads, bound %0d", rd_pg, PG_RD_MAX));
    if (t_rsv >= 0 && rd_rsv > RSV_MAX)
      idn_env_log::err("test", $sformatf(
                       "the program reserved after %0d reads completed, bound %0d", rd_rsv, RSV_MAX
                       ));
    // Reads go on after it.
    rd_aft0 = n_rd;
    foreach (die_aft0[i]) die_aft0[i] = n_rd_die[i];
    env.wait_core(AFT_WIN);
    bad_aft = (n_rd - rd_aft0) < AFT_MIN;
    foreach (die_aft0[i]) if (n_rd_die[i] == die_aft0[i]) bad_aft = 1;
    idn_env_log::info("test", $sformatf(
                      "%0d reads completed in the %0d cycles after it (dies: %0d %0d %0d %0d)",
                      n_rd - rd_aft0,
                      AFT_WIN,
                      n_rd_die[0] - die_aft0[0],
                      n_rd_die[1] - die_aft0[1],
                      n_rd_die[2] - die_aft0[2],
                      n_rd_die[3] - die_aft0[3]
                      ));
    if (bad_aft)
      idn_env_log::err("test", $sformatf(
                       "reads after the program: %0d in %0d cycles (at least %0d, one per die)",
                       n_rd - rd_aft0,
                       AFT_WIN,
                       AFT_MIN
                       ));
    stop = 1;
    wait_done(p, 300000);
    wait (n_live == 0);
    w = mk(IDN_OPC_READ, 1, pg_planes == 1 ? 2'b01 : 2'b11, PG_BLK, 0, '0, TT);
    do_cmd(w, 0);
  endtask
endclass
