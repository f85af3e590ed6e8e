// tb_fe_cbfair_w_test: fairness of the copyback credit hold, fixed unequal weights
//   (+test=cbfair_w, datacenter).
// Function: front-end chapter, Die credits and the copyback credit hold (Takes in the
//   round, Shares). Five fixed rounds of unequal weights, each with one ring posting
//   copybacks from die a to die b back to back and one to three readers posting reads to a
//   and b only; the stub serves the two dies once every gap cycles. Per round: the shares
//   of the dispatches to the two dies of the copyback ring and the readers within 25 % of
//   their weight shares, and every copyback within the bound B after its ring's previous
//   one. The rounds are those in which readers of small weight took the credits beyond the
//   holder's need out of proportion. Datacenter only (256 tags; with 16 tags a ring's open
//   commands, not the arbiter, limit its share): fails in another configuration.
// Latency, handshakes: included in tb_idn_fe; uses its models and tasks (tb_fe_cbfair_test).
// Per round: weights, copyback ring, source and destination die, readers, gap in dispatch
// times.
localparam int unsigned FW_N = 5;
localparam int unsigned FW_W[FW_N][4] = '{
    '{1, 3, 6, 7},
    '{6, 1, 3, 8},
    '{1, 8, 7, 2},
    '{2, 6, 1, 2},
    '{3, 8, 2, 1}
};
localparam int unsigned FW_H[FW_N] = '{3, 3, 2, 1, 2};
localparam int unsigned FW_A[FW_N] = '{2, 11, 10, 16, 22};
localparam int unsigned FW_B[FW_N] = '{8, 8, 3, 1, 6};
localparam int unsigned FW_RD[FW_N] = '{4'b0101, 4'b0011, 4'b0001, 4'b1100, 4'b1000};
localparam int unsigned FW_GAP[FW_N] = '{4, 3, 4, 4, 4};

task automatic test_cbfair_w();
  vif.fetch_en <= 1'b1;
  fw.cb_pct = 0;
  fw.invalid_pct = 0;
  if (CFG.NUM_TAGS < 64 || NDIES < 23) tb_fail("cbfair_w: a datacenter test");
  for (int k = 0; k < FW_N; k++) begin
    string what;
    for (int r = 0; r < NSQ; r++) begin
      fw.weight[r] = FW_W[k][r];
      vif.ring_regs[r].sq_weight <= 8'(fw.weight[r]);
    end
    what = $sformatf(
        "fixed round %0d (weights %0d %0d %0d %0d, readers %4b)",
        k,
        fw.weight[0],
        fw.weight[1],
        fw.weight[2],
        fw.weight[3],
        FW_RD[k]
    );
    wait_cycles(5);
    fr_run(FW_H[k], FW_A[k], FW_B[k], FW_RD[k], FW_GAP[k] * CB_DPC, 0, 20000, what);
    fr_shares(FW_RD[k] | (1 << FW_H[k]), what);
  end
endtask
