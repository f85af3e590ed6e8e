// sched_cfg: knobs of one scheduler test, read from plusargs.
class sched_cfg;
  int unsigned seed = 1;
  int unsigned ncmd = 2000;  // commands to send
  int unsigned susp = 0;  // suspend enabled (register and opcodes)
  int unsigned susp_opc = 1;  // suspend/resume opcodes enabled (with susp)
  int unsigned retry_pct = 0;  // reads that get a retry sequence
  int unsigned tmo_pct = 0;  // per mille of operations that time out
  int unsigned abort_pct = 0;  // per mille of cycles with an abort
  int unsigned ferr_pct = 0;  // per mille of program fetches that fail (AXI error or abort)
  int unsigned rst_mid = 0;  // reset under traffic after this many commands (0: no)
  int unsigned pair_pct = 30;  // commands followed by their two-plane partner
  int unsigned prio = 0;  // directed read priority check
  int unsigned pool = 0;  // slot pool model of the buffer manager (free count, quota)
  int unsigned quota = CFG.BUF_SECTORS / 2;  // program quota register value
  int unsigned dl = 0;  // directed liveness scenario (1: cache and quota, 2: die-wide)
  int unsigned land_tmo = 0;  // per mille of read data outputs that end just after a timeout
  int unsigned rtdir = 0;  // directed retry phase (restore per request, port wait)
  int unsigned mw = 0;  // directed two-plane program merge phase
  int unsigned hot = 0;  // directed phase: programs and an erase of a die kept busy by reads
  int unsigned rsv = 0;  // directed phase: program-class grants while reads fill the buffer
  int unsigned pgstarve = 0;  // directed phase: a two-plane program among one-plane reads
  int unsigned erstarve = 0;  // directed phase: erase (1) or read (2) behind a program stream
  int unsigned cache_pg = 1;  // cache program opcode enabled (its reset value)
  int unsigned t_rd = 0;  // fixed array and data time of a read in the channel model (0: random)
  int unsigned t_pg = 0;  // fixed array time of a program in the channel model (0: random)
  int unsigned free_gap = 0;  // a read's slots freed one by one this many cycles apart (0: whole)
  int unsigned seq_room = 0;  // a die's sequencer room also needs the model's pending slot empty
  int unsigned cb_pct = 0;  // commands that are copybacks
  int unsigned cb_fail = 0;  // copyback outcomes that are not ok (read failed)
  int unsigned cb_rt_pct = 0;  // copybacks whose read is retried (one to three attempts)
  int unsigned cb_pairs = 0;  // copybacks and programs on die pairs (2d, 2d+1), two planes
  int unsigned cbdir = 0;  // directed copyback phase (1: order, 2: abort, 3: deadlock)
  int unsigned trace = 0;  // print commands, operations, events, grants, fetches, outcomes
  // The liveness bound of this test's kind (idn_sched_tb_pkg::live_bound) and the cycle
  // watchdog, above it so that a stall fires the liveness check first.
  longint unsigned live = 0;
  longint unsigned watchdog = 0;
  string name = "sched";

  // A copyback test: the copyback checks of the scoreboard are on.
  function bit cb_on();
    return (cb_pct != 0) || (cbdir != 0) || (cb_pairs != 0) || (rsv != 0);
  endfunction

  function void read_args();
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ncmd=%d", ncmd));
    void'($value$plusargs("susp=%d", susp));
    void'($value$plusargs("susp_opc=%d", susp_opc));
    void'($value$plusargs("retry_pct=%d", retry_pct));
    void'($value$plusargs("tmo_pm=%d", tmo_pct));
    void'($value$plusargs("abort_pm=%d", abort_pct));
    void'($value$plusargs("ferr_pm=%d", ferr_pct));
    void'($value$plusargs("rst_mid=%d", rst_mid));
    void'($value$plusargs("pair_pct=%d", pair_pct));
    void'($value$plusargs("prio=%d", prio));
    void'($value$plusargs("pool=%d", pool));
    void'($value$plusargs("quota=%d", quota));
    void'($value$plusargs("dl=%d", dl));
    void'($value$plusargs("land_tmo=%d", land_tmo));
    void'($value$plusargs("rtdir=%d", rtdir));
    void'($value$plusargs("mw=%d", mw));
    void'($value$plusargs("hot=%d", hot));
    void'($value$plusargs("rsv=%d", rsv));
    void'($value$plusargs("pgstarve=%d", pgstarve));
    void'($value$plusargs("erstarve=%d", erstarve));
    void'($value$plusargs("cache_pg=%d", cache_pg));
    void'($value$plusargs("t_rd=%d", t_rd));
    void'($value$plusargs("t_pg=%d", t_pg));
    void'($value$plusargs("free_gap=%d", free_gap));
    void'($value$plusargs("seq_room=%d", seq_room));
    void'($value$plusargs("cb_pct=%d", cb_pct));
    void'($value$plusargs("cb_fail=%d", cb_fail));
    void'($value$plusargs("cb_rt_pct=%d", cb_rt_pct));
    void'($value$plusargs("cb_pairs=%d", cb_pairs));
    void'($value$plusargs("cbdir=%d", cbdir));
    void'($value$plusargs("trace=%d", trace));
    live = live_bound(cb_on(), quota);
    if (!$value$plusargs("watchdog=%d", watchdog))
      watchdog = (live + 500000 > 3000000) ? live + 500000 : 3000000;
    void'($value$plusargs("name=%s", name));
  endfunction
endclass
