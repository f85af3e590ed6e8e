// idn_test_read_hot: programs of a die that reads keep coming to (scheduler chapter,
// Liveness: reads go first, but every other wait of a die is bounded, reads first for 255
// cycles, and every queue entry is issued). Four pages of die 0 are programmed; die tR 400,
// tPROG 800; rings 1, 2 and 3 keep NRD reads of that die in flight (two sectors each, over
// the four blocks, each read posted again when one completes), well inside the die's
// queue; 2,000 cycles later ring 0 posts NPG two-sector programs to three other blocks of
// the same die. Every program must complete within PG_MAX cycles of its posting (each one
// waits for reads at most the bound and for the programs before it; 20,000 cycles is many
// times that at these array times); after the programs, or PG_WIN cycles without them, the
// reads stop and everything drains. Reads and programs are checked by the scoreboard and
// the reference model; the read count during the window is printed.
class idn_test_read_hot extends idn_test_base;
  localparam int unsigned NRD = 5;
  localparam int unsigned NPG = 3;
  localparam longint PG_MAX = 20000;
  localparam longint PG_WIN = 100000;
  localparam logic [31:0] SMASK = 32'h0000_0003;
  bit stop;
  int unsigned n_rd;
  int unsigned n_live;  // reader threads still running
  int unsigned t;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.set_watchdog(600_000);
  endfunction

  task reader(int unsigned k);
    int unsigned n = 0;
    while (!stop) begin
      idn_cmd r = mk(IDN_OPC_READ, 0, 2'b01, 10 + (k + n) % 4, 0, SMASK, t);
      env.fw.submit(r, 1 + k % 3);
      wait_done(r, 200000);
      n++;
      n_rd++;
    end
    n_live--;
  endtask

  task body();
    idn_cmd w, p[NPG];
    longint t0, lat;
    int unsigned rd0;
    bit all;
    t = CFG.T_MIN;
    fast_nand(400, 800, 4000);
    for (int b = 0; b < 4; b++) begin
      w = mk(IDN_OPC_PROGRAM, 0, 2'b01, 10 + b, 0, '0, t);
      do_cmd(w, 0);
    end
    stop   = 0;
    n_live = NRD;
    for (int k = 0; k < NRD; k++) begin
      automatic int unsigned kk = k;
      fork
        reader(kk);
      join_none
    end
    env.wait_core(2000);
    rd0 = n_rd;
    foreach (p[j]) begin
      p[j] = mk(IDN_OPC_PROGRAM, 0, 2'b01, 20 + j, 0, SMASK, t);
      env.fw.submit(p[j], 0);
    end
    t0  = env.evif.ccyc;
    all = 0;
    while (!all && env.evif.ccyc - t0 < PG_WIN) begin
      @(negedge env.evif.clk_core);
      all = 1;
      foreach (p[j]) all &= p[j].done;
    end
    foreach (p[j]) begin
      lat = p[j].done ? p[j].cpl_cyc - p[j].submit_cyc : -1;
      idn_env_log::info("test", $sformatf(
                        "program %0d (tag %0d): %s %0d cycles after its posting",
                        j,
                        p[j].tag,
                        p[j].done ? "completed" : "not completed",
                        p[j].done ? lat : env.evif.ccyc - p[j].submit_cyc
                        ));
      if (!p[j].done || lat > PG_MAX)
        idn_env_log::err("test", $sformatf(
                         "program %0d of the read-hot die: %s, bound %0d cycles (%0d reads %s)",
                         j,
                         p[j].done ? $sformatf(
                             "completed after %0d cycles", lat
                         ) : $sformatf(
                             "not completed in %0d cycles", PG_WIN
                         ),
                         PG_MAX,
                         n_rd - rd0,
                         "completed meanwhile"
                         ));
    end
    idn_env_log::info("test", $sformatf(
                      "%0d reads completed while the programs were outstanding", n_rd - rd0));
    stop = 1;
    foreach (p[j]) wait_done(p[j], 200000);
    wait (n_live == 0);
  endtask
endclass
