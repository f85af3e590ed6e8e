// sched_mw: directed two-plane program merge phase of the scheduler test (+mw=1), before the
//   random phase. Scheduler chapter, dispatch: the oldest ready program is merged with a
//   ready partner, and a program waits up to 255 cycles for a partner whose data is coming
//   (a partner queued, reserving, or with its data being fetched).
//   Each round sends two single-plane programs of one idle die, same block, page, t and raw,
//   planes 0 and 1, back to back. Their fetches end after independent delays of 10 to
//   FETCH_MAX (150) cycles, inside the wait bound, so the first whose data is ready waits
//   while the other's data is still coming. Every round must issue one merged program of
//   both tags (the scoreboard checks its fields).
class sched_mw;
  sched_test t;
  localparam int ROUNDS = 8;
  localparam int ROUND_MAX = 20000;  // cycles each round may take

  function new(sched_test test);
    t = test;
  endfunction

  function int find_prog(int die, int blk, logic [1:0] pm);
    foreach (t.sb.tags[g]) begin
      if (t.sb.tags[g].busy && (t.sb.tags[g].cmd.die == die) &&
          (t.sb.tags[g].cmd.block == blk) && (t.sb.tags[g].cmd.plane_mask == pm))
        return g;
    end
    t.sb.fail("directed program not found");
    return 0;
  endfunction

  function bit started(int g);
    return t.sb.tags[g].issued || t.sb.tags[g].op_done;
  endfunction

  task run();
    t.fe.rand_en = 0;
    for (int r = 0; r < ROUNDS; r++) begin
      int die = r % NUM_DIES;
      int blk = 40 + 2 * r;
      int a, b, m0;
      longint t0;
      m0 = t.sb.n_merged_pg;
      t.fe.directed.push_back(t.dcmd_at(idn_pkg::IDN_NOP_PROGRAM, die, blk, 2'b01));
      t.fe.directed.push_back(t.dcmd_at(idn_pkg::IDN_NOP_PROGRAM, die, blk, 2'b10));
      while (t.fe.directed.size() != 0) t.cycle();
      a  = find_prog(die, blk, 2'b01);
      b  = find_prog(die, blk, 2'b10);
      t0 = t.cycles;
      while (!(started(
          a
      ) && started(
          b
      ))) begin
        if (t.cycles - t0 > ROUND_MAX) t.sb.fail($sformatf("merge round %0d: not issued", r));
        t.cycle();
      end
      if (t.sb.n_merged_pg != m0 + 1)
        t.sb.fail(
            $sformatf(
            "merge round %0d: programs of tags %0d and %0d (die %0d) issued unmerged", r, a, b, die
            ));
      while (t.sb.busy_count() != 0) begin
        if (t.cycles - t0 > ROUND_MAX) t.sb.fail($sformatf("merge round %0d: not finished", r));
        t.cycle();
      end
    end
    t.fe.rand_en = 1;
  endtask
endclass
