// tb_fe_cbfair_rand_test: fairness of the copyback credit hold, random (+test=cbfair_rand).
// Function: front-end chapter, Die credits and the copyback credit hold (Fairness and the
//   bound after a release). Rounds on a fixed seed, each with random weights (1..8), a random
//   copyback ring, a random pair of dies (one die in some rounds), a random service gap of
//   the two dies, random readers among the other rings (at least one) and a random part of
//   their reads to other dies. Checked per round: every copyback on cmd_o within the bound
//   B of the specification after its ring's previous one; the shares of the dispatches to
//   the two dies of the copyback ring and the readers within 25 % of their weight shares
//   (datacenter; boot prints them: with 16 tags, four per ring, a ring's open commands and
//   not the arbiter limit its share). Ends with the bench's final checks.
// Latency, handshakes: included in tb_idn_fe; uses its models and tasks (tb_fe_cbfair_test).
task automatic test_cbfair_rand();
  vif.fetch_en <= 1'b1;
  fw.cb_pct = 0;
  fw.invalid_pct = 0;
  // Boot has 16 tags, a quarter per ring: a ring then has at most four commands open and a
  // copyback ring of a large weight is held by its tags, not by the arbiter, so the shares
  // are checked in datacenter only (256 tags) and printed in boot.
  fr_check = (CFG.NUM_TAGS >= 64);
  for (int k = 0; k < 6; k++) begin
    int unsigned h;
    int unsigned a;
    int unsigned b;
    int unsigned rd;
    int unsigned gap;
    int unsigned bg;
    string       what;
    for (int r = 0; r < NSQ; r++) begin
      fw.weight[r] = 1 + $urandom_range(7);
      vif.ring_regs[r].sq_weight <= 8'(fw.weight[r]);
    end
    h = $urandom_range(NSQ - 1);
    a = $urandom_range(NDIES - 1);
    b = ($urandom_range(3) == 0) ? a : $urandom_range(NDIES - 1);
    do rd = $urandom_range(15) & ~(1 << h); while (rd == 0);
    gap = CB_DPC * (2 + $urandom_range(4));
    bg = ($urandom_range(1) == 0) ? 0 : $urandom_range(30);
    what = $sformatf(
        "round %0d (weights %0d %0d %0d %0d, readers %b, %0d %% elsewhere)",
        k,
        fw.weight[0],
        fw.weight[1],
        fw.weight[2],
        fw.weight[3],
        rd,
        bg
    );
    wait_cycles(5);
    fr_run(h, a, b, rd, gap, bg, 20000 + $urandom_range(10000), what);
    fr_shares(rd | (1 << h), what);
  end
endtask
