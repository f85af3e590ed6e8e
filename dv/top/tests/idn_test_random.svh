// idn_test_random: random mixed traffic on a fixed seed across all dies: programs of one
// or two planes at random t, reads of random sector subsets with random bit errors (up to
// t, sometimes t+1), reads of erased pages, erases, small commands and invalid
// descriptors, on all four rings, with random AXI latency, out-of-order and interleaved
// responses and back-pressure on every channel, and batched doorbells. Commands touching
// one block go through one ring, so the model's submission order is the fetch order.
// Plusargs: +ncmd=<n> (default 160), +bp=<ready percent> (default 70).
class idn_test_random extends idn_test_base;
  localparam int unsigned BLKS = 3;  // blocks used per die
  localparam int unsigned PAGES = 4;  // pages programmed per block before it is erased
  typedef struct {
    logic [1:0]  planes;
    int unsigned t;
    idn_cmd      prog;
    int unsigned reads_out;
  } pinfo_t;

  pinfo_t pages[int][int][int];  // die, block, page
  int unsigned next_page[int][int];
  idn_cmd reads[$];

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    int unsigned bp;
    if (!$value$plusargs("bp=%d", bp)) bp = 70;
    env.cfg.backpressure(bp);
    env.cfg.lat_max = 60;
    env.cfg.ooo = 1;
    env.cfg.interleave = 1;
    env.cfg.coal_count = 4;
    env.cfg.coal_timeout = 400;
    env.cfg.poll_slow = 5000;  // completions without the interrupt flag
    env.cfg.weight = '{1, 2, 3, 4};
    env.set_watchdog(4_000_000);
  endfunction

  function int unsigned rnd_t();
    case ($urandom_range(
        3, 0
    ))
      0: return CFG.T_MIN;
      1: return CFG.T_MAX;
      default: return $urandom_range(CFG.T_MAX, CFG.T_MIN);
    endcase
  endfunction

  function logic [31:0] rnd_mask(logic [1:0] planes);
    logic [31:0] m;
    do m = $urandom() & full_mask(planes); while (m == 0);
    return m;
  endfunction

  task body();
    int unsigned ncmd;
    if (!$value$plusargs("ncmd=%d", ncmd)) ncmd = 160;
    fast_nand();
    for (int d = 0; d < NUM_DIES; d++) for (int b = 0; b < BLKS; b++) next_page[d][b] = 0;
    for (int n = 0; n < ncmd; n++) begin
      int unsigned d = $urandom_range(NUM_DIES - 1, 0);
      int unsigned bi = $urandom_range(BLKS - 1, 0);
      int unsigned blk = 16 + bi;
      int unsigned ring = (d + bi) % 4;
      int unsigned kind = $urandom_range(99, 0);
      bit bell = ($urandom_range(3, 0) != 0);
      idn_cmd c;
      // Reap bookkeeping of finished reads.
      for (int i = reads.size() - 1; i >= 0; i--) begin
        if (!reads[i].done) continue;
        pages[reads[i].die][reads[i].block-16][reads[i].page].reads_out--;
        reads.delete(i);
      end
      if (kind < 30) begin
        int unsigned pg = next_page[d][bi];
        if (pg == PAGES) begin
          bit busy = 0;
          for (int q = 0; q < PAGES; q++) if (pages[d][bi][q].reads_out != 0) busy = 1;
          if (busy) continue;
          c = mk(IDN_OPC_ERASE, d, 2'b11, blk, 0);
          next_page[d][bi] = 0;
          for (int q = 0; q < PAGES; q++) pages[d][bi].delete(q);
        end else begin
          pinfo_t pi;
          pi.planes = CFG.PLANES > 1 ? 2'($urandom_range(3, 1)) : 2'b01;
          pi.t = rnd_t();
          c = mk(IDN_OPC_PROGRAM, d, pi.planes, blk, pg, '0, pi.t);
          pi.prog = c;
          pi.reads_out = 0;
          pages[d][bi][pg] = pi;
          next_page[d][bi] = pg + 1;
        end
      end else if (kind < 80) begin
        int unsigned pg = $urandom_range(PAGES - 1, 0);
        if (pages[d][bi].exists(pg)) begin
          pinfo_t pi = pages[d][bi][pg];
          logic [1:0] pl = pi.planes;
          if (pl == 2'b11 && $urandom_range(1, 0)) pl = 2'($urandom_range(2, 1));
          c = mk(IDN_OPC_READ, d, pl, blk, pg, rnd_mask(pl), pi.t);
          if (pi.prog.done && pi.reads_out == 0 && $urandom_range(1, 0)) inject(c, pi.t);
          pages[d][bi][pg].reads_out++;
          reads.push_back(c);
        end else begin
          // A page not programmed since the last erase: erased sectors.
          if (pg < next_page[d][bi]) continue;
          c = mk(IDN_OPC_READ, d, 2'b11, blk, pg, rnd_mask(2'b11), rnd_t());
        end
      end else if (kind < 85) begin
        c = mk(IDN_OPC_READ, d, 2'b01, blk, 0, '0, CFG.T_MAX + 1);  // invalid t
      end else begin
        case ($urandom_range(
            2, 0
        ))
          0: begin
            c = mk(IDN_OPC_READ_ID, d, 2'b00, 0, 0);
            c.feat_addr = 8'h00;
          end
          1: c = mk(IDN_OPC_GET_FEAT, d, 2'b00, 0, 0);
          default: c = mk(IDN_OPC_READ_STATUS, d, 2'b00, 0, 0);
        endcase
      end
      c.flags[IDN_FLAG_IRQ] = $urandom_range(3, 0) != 0;
      env.fw.submit(c, ring, -1, bell);
      if (c.opc == IDN_OPC_READ_STATUS) c.chk_result = 0;  // the die may be busy
      if (!bell) begin
        // The doorbell follows with the next command of the ring, or here after a pause.
        env.wait_core($urandom_range(200, 0));
        env.fw.doorbell(ring);
      end
      if ($urandom_range(7, 0) == 0) env.wait_core($urandom_range(3000, 0));
    end
    for (int r = 0; r < 4; r++) env.fw.doorbell(r);
  endtask

  // Random errors in the selected sectors, keeping each sector at or below t, except now
  // and then one sector at t+1.
  function void inject(idn_cmd c, int unsigned t);
    for (int b = 0; b < 32; b++) begin
      idn_ref_page r;
      int unsigned have, n;
      if (!c.sect_mask[b]) continue;
      r = env.refm.pg(c.die, b / IDN_SPP_MAX, c.block, c.page);
      have = r.nerr(b % IDN_SPP_MAX, 0);
      if (have > t) continue;
      n = $urandom_range(t - have, 0);
      if ($urandom_range(15, 0) == 0) n = t + 1 - have;
      env.refm.inject_errors(c.die, b / IDN_SPP_MAX, c.block, c.page, b % IDN_SPP_MAX, n, t,
                             $urandom_range(3, 0));
    end
  endfunction
endclass
