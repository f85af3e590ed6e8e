// tb_idn_fe_bkt: unit test of the regulator token bucket (idn_fe_bkt).
// Function: drives enable, rate, burst and charges and compares the level and the
//   eligible flag every cycle with a cycle model written from the bucket's specification
//   (level' = min(burst, level + rate - charge); inputs reach the level three cycles after
//   they are presented; while disabled the level is the burst; a charge only while
//   eligible; eligible means level at least zero or disabled, held low while a charge is
//   on its way). Tests (+test=): sat (saturation at the burst limit), extreme (largest rate,
//   burst and charges, rate zero: no wrap), change (rate and burst changed while running,
//   the burst lowered below the level), enable (enable toggled mid-run), rand (all of it at
//   random). Each test also checks the bucket's ordering rules: level never above the burst
//   limit, never below minus the largest charge.
// Latency, handshakes: core clock 2.5 ns (time unit 1 ps); watchdog +cycles=.
module tb_idn_fe_bkt;
  import idn_pkg::*;

  localparam int unsigned F = IDN_BKT_FRAC_W;
  localparam longint RATE_MAX = (longint'(1) << IDN_BKT_RATE_W) - 1;
  localparam longint BURST_MAX = (longint'(1) << IDN_BKT_BURST_W) - 1;
  localparam longint CHG_MAX = (longint'(1) << IDN_BKT_CHG_W) - 1;

  logic clk = 1'b0;
  always #1250 clk = ~clk;

  logic                       rst_n;
  logic                       en;
  logic [ IDN_BKT_RATE_W-1:0] rate;
  logic [IDN_BKT_BURST_W-1:0] burst;
  logic                       chg_valid;
  logic [  IDN_BKT_CHG_W-1:0] chg;
  logic                       elig;

  idn_fe_bkt dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .en_i       (en),
      .rate_i     (rate),
      .burst_i    (burst),
      .chg_valid_i(chg_valid),
      .chg_i      (chg),
      .elig_o     (elig)
  );

  string name;
  string test;
  int unsigned seed;
  int unsigned max_cycles;
  longint unsigned cycle;
  int unsigned n_chg;
  int unsigned n_sat;
  int unsigned n_neg;

  task automatic fail(string why);
    $display("IDN-TEST FAIL %s %s (cycle %0d)", name, why, cycle);
    $fatal(1, "bucket test failed");
  endtask

  // ---------------------------------------------------------------------------------------
  // Cycle model: inputs of the last three cycles, level and flag in bytes x 2^F.
  // ---------------------------------------------------------------------------------------
  typedef struct {
    bit     en;
    longint rate;
    longint burst;
    bit     chg;
    longint amt;
  } in_t;

  in_t    hist     [3];  // hist[0] presented in this cycle, hist[2] two cycles ago
  longint m_lvl;
  bit     m_elig_q;

  function automatic bit m_elig();
    return m_elig_q && !hist[1].chg && !hist[2].chg;
  endfunction

  // One clock edge of the model: the level takes the inputs presented two cycles ago.
  function automatic void m_step();
    in_t    a;
    longint cap;
    longint nxt;
    a   = hist[2];
    cap = a.burst <<< F;
    if (!a.en) nxt = cap;
    else begin
      nxt = m_lvl + a.rate - (a.chg ? (a.amt <<< F) : 0);
      if (nxt > cap) begin
        nxt = cap;
        n_sat++;
      end
    end
    m_lvl    = nxt;
    m_elig_q = !a.en || (nxt >= 0);
    if (nxt < 0) n_neg++;
    hist[2] = hist[1];
    hist[1] = hist[0];
  endfunction

  // Every edge the model steps; the results are compared at the falling edge.
  always @(posedge clk) begin
    cycle++;
    if (cycle > max_cycles) fail($sformatf("watchdog: %0d cycles", max_cycles));
    if (rst_n) m_step();
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (longint'(dut.lvl_q) != m_lvl) begin
        fail($sformatf("level %0d, model %0d (x 2^-%0d bytes)", longint'(dut.lvl_q), m_lvl, F));
      end
      if (elig !== m_elig()) fail($sformatf("eligible %b, model %b", elig, m_elig()));
      if (m_lvl < -(CHG_MAX <<< F)) fail("level below minus the largest charge");
    end
  end

  // Present inputs after the edge; hist[0] records what the DUT sees at the next edge.
  task automatic present(bit e, longint r, longint b, bit c, longint amt);
    en        <= e;
    rate      <= IDN_BKT_RATE_W'(r);
    burst     <= IDN_BKT_BURST_W'(b);
    chg_valid <= c;
    chg       <= IDN_BKT_CHG_W'(amt);
    hist[0].en = e;
    hist[0].rate = r;
    hist[0].burst = b;
    hist[0].chg = c && e;
    hist[0].amt = amt;
    if (c) n_chg++;
  endtask

  // Run n cycles at fixed settings, charging amt whenever the bucket is eligible and a
  // random draw below pct succeeds.
  task automatic run(int unsigned n, bit e, longint r, longint b, longint amt, int pct = 100);
    for (int unsigned i = 0; i < n; i++) begin
      @(posedge clk);
      #1;
      present(e, r, b, elig && ($urandom_range(99) < pct), amt);
    end
  endtask

  initial begin
    if (!$value$plusargs("name=%s", name)) name = "fe_bkt";
    if (!$value$plusargs("test=%s", test)) test = "rand";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 400000;
    void'($urandom(seed));
    rst_n     = 1'b0;
    en        = 1'b0;
    rate      = '0;
    burst     = '0;
    chg_valid = 1'b0;
    chg       = '0;
    foreach (hist[i]) hist[i] = '{0, 0, 0, 0, 0};
    m_lvl    = 0;
    m_elig_q = 1;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    case (test)
      "sat": begin
        // Filling from the burst (enabled from disabled): stays at the burst limit; a
        // rate far above the burst saturates every cycle; charges below the rate.
        run(50, 1, 3 << (F - 2), 1000, 0, 0);
        run(200, 1, 200 << F, 100, 0, 0);
        run(500, 1, 200 << F, 100, 150, 50);
        run(2000, 1, 1 << (F - 4), 64, 64, 100);
        if (m_lvl != (64 <<< F) && n_sat == 0) fail("never saturated");
      end
      "extreme": begin
        // Largest charges against rate zero: deepest debt, no wrap; then the largest rate
        // and burst: the level saturates at the largest burst without overflow.
        run(100, 1, 0, 0, CHG_MAX, 100);
        run(100, 1, 0, BURST_MAX, CHG_MAX, 100);
        run(3000, 1, RATE_MAX, BURST_MAX, CHG_MAX, 100);
        run(70000, 1, RATE_MAX, BURST_MAX, 0, 0);
        if (m_lvl != (BURST_MAX <<< F)) fail("largest burst not reached");
        run(200, 1, 1, BURST_MAX, CHG_MAX, 100);
        run(200, 1, RATE_MAX, 0, CHG_MAX, 100);
        run(1000, 1, 0, BURST_MAX, CHG_MAX, 100);
      end
      "change": begin
        // Burst lowered below the level, raised again; rate changes with charges in flight.
        run(300, 1, 40 << F, 60000, 0, 0);
        run(5, 1, 40 << F, 1000, 0, 0);
        run(300, 1, 40 << F, 1000, 512, 30);
        for (int k = 0; k < 200; k++) begin
          run(1 + $urandom_range(20), 1, longint'($urandom_range(1 << (F + 6))),
              longint'($urandom_range(20000)), longint'($urandom_range(4096)), 60);
        end
      end
      "enable": begin
        for (int k = 0; k < 100; k++) begin
          run(1 + $urandom_range(40), k % 2, 1 << F, 8192, 4096, 80);
        end
        run(200, 1, 1 << (F - 3), 2048, 4096, 100);
        run(3, 0, 1 << (F - 3), 2048, 4096, 100);
        run(200, 1, 1 << (F - 3), 2048, 4096, 100);
      end
      "rand": begin
        for (int k = 0; k < 2000; k++) begin
          longint r;
          longint b;
          case ($urandom_range(
              3
          ))
            0: r = longint'($urandom_range(255));
            1: r = longint'($urandom()) & RATE_MAX;
            2: r = longint'($urandom_range(1 << (F + 5)));
            default: r = RATE_MAX;
          endcase
          b = ($urandom_range(4) == 0) ? BURST_MAX : longint'($urandom_range(70000));
          run(1 + $urandom_range(60), $urandom_range(9) != 0, r, b, longint'($urandom()) & CHG_MAX,
              $urandom_range(100));
        end
      end
      default: fail({"unknown test ", test});
    endcase
    run(10, 0, 0, 0, 0, 0);
    $display("fe_bkt %s: %0d cycles, %0d charges, %0d saturated steps, %0d cycles in debt", test,
             cycle, n_chg, n_sat, n_neg);
    if (n_chg == 0) fail("no charge applied");
    $display("IDN-TEST PASS %s", name);
    $finish;
  end
endmodule
