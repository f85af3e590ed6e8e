// idn_env_cfg: knobs of one test run: memory model latency and back-pressure, interrupt
// coalescing, firmware behaviour and the watchdog. A test changes them before env.start().
class idn_env_cfg;
  // AXI memory model (host cycles unless noted)
  int unsigned lat_min = 2;
  int unsigned lat_max = 30;
  bit fixed_lat = 0;
  int unsigned fixed_lat_cyc = 125;  // 100 core cycles at the 2.5/2.0 ns clock ratio
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned r_valid_pct = 100;
  int unsigned b_valid_pct = 100;
  bit ooo = 1;  // responses out of order across IDs
  bit interleave = 0;  // read beats of different IDs interleaved
  // Firmware
  int unsigned sq_log2 = 6;  // ring sizes, 2^n entries
  int unsigned cq_log2 = 6;
  bit use_irq = 1;  // reap on the completion interrupt, else poll
  int unsigned coal_count = 1;
  int unsigned coal_timeout = 2000;
  int unsigned poll_int = 50;  // host cycles between completion ring polls
  int unsigned poll_slow = 0;  // interrupt mode: also poll after this many quiet cycles (0 never)
  int unsigned weight[4] = '{1, 1, 1, 1};
  // Watchdogs in core cycles: the whole test, and the longest time without a completion
  // while commands are outstanding (longer than the longest die operation of a test)
  longint watchdog = 2_000_000;
  longint stall_limit = 300_000;

  function void backpressure(int unsigned pct);
    ar_ready_pct = pct;
    aw_ready_pct = pct;
    w_ready_pct  = pct;
    r_valid_pct  = pct;
    b_valid_pct  = pct;
  endfunction
endclass
