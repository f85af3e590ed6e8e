// buf_test: the buffer manager tests, selected by +test=<scenario> (default: the name).
// Function:
//   buf_fair   a large reservation waits at the head while the free list is short and small
//              requests queue behind it; it is granted as soon as it fits, the small ones
//              after it (no starvation, arrival order).
//   buf_quota  program reservations against PROG_QUOTA: random traffic, then a directed
//              case where the quota is full, a program request waits, a read request behind
//              it waits too, and both go once a program slot is freed.
//   buf_random concurrent owners on every lookup port reserve, walk, hold and free random
//              chains (reads and programs); then the free-list integrity check.
//   buf_banks  every client port at once writes and reads its own slots with random idle
//              cycles and streaming, checking data, latency and order.
//   buf_reset  reset asserted under reservation and client traffic, then initialization,
//              random traffic and the integrity check.
//   buf_release the quota in force: a register quota of every slot is limited to
//              N_SLOTS - MAX_RD (prog_room_o), a read of MAX_RD is granted at once beside a
//              full quota, a further program waits; then chains of 1..MAX_RD slots are
//              released through the release port and every slot is back exactly once.
// Every test ends with the integrity check: all slots free, then reserved again as chains
// that together hold every slot exactly once.
class buf_test;
  virtual idn_buf_if vif;
  string             name;
  buf_sb             sb;
  buf_res_agent      res;
  int                next_owner;

  function new(virtual idn_buf_if vif, string name);
    this.vif  = vif;
    this.name = name;
    sb        = new(name);
  endfunction

  function void idle_all();
    vif.req_valid = '0;
    vif.req       = '0;
    vif.ctl       = '0;
    if (res != null) res.idle();
  endfunction

  task start_agents();
    res = new(vif, sb);
    res.idle();
    fork
      res.run();
    join_none
  endtask

  task reset_dut();
    vif.rst_n = 1'b0;
    idle_all();
    sb.reset();
    repeat (4) @(posedge vif.clk);
    #1 vif.rst_n = 1'b1;
    wait_init();
  endtask

  // After reset the free list fills in N_SLOTS cycles; no grant before.
  task wait_init();
    longint unsigned t0 = vif.cycle;
    do begin
      @(posedge vif.clk);
      if (vif.res_req_ready && (int'(vif.free_count) != N_SLOTS)) begin
        sb.fail("reservation ready before the free list was complete");
      end
    end while (int'(vif.free_count) != N_SLOTS);
    if (vif.cycle - t0 > N_SLOTS + 4) sb.fail("free-list initialization too slow");
  endtask

  // The model's quota is the one in force: the register value limited to N_SLOTS - MAX_RD.
  task set_quota(int q);
    sb.quota           = (q > N_SLOTS - MAX_RD) ? N_SLOTS - MAX_RD : q;
    vif.ctl.prog_quota = idn_pkg::IDN_SLOT_W'(q);
  endtask

  // One owner: reserve, walk, hold, free in random order through random free ports.
  task owner(int port, int n_iter, int max_count, int prog_pct);
    int who;
    int head;
    int count;
    bit prog;
    int slots [$];
    who = next_owner++;
    for (int it = 0; it < n_iter; it++) begin
      count = $urandom_range(max_count, 1);
      prog  = ($urandom_range(99) < prog_pct);
      if (prog && (count > sb.quota)) count = sb.quota;
      res.reserve(count, prog, head);
      res.walk(port, head, count, prog, who, slots);
      repeat ($urandom_range(40)) @(posedge vif.clk);
      slots.shuffle();
      foreach (slots[i]) res.free($urandom_range(N_FREE - 1), slots[i], who);
    end
  endtask

  task check_integrity();
    int who;
    int head;
    int left;
    int count;
    int slots[$];
    int all[$];
    if (sb.n_owned != 0) sb.fail("slots still held before the integrity check");
    repeat (4) @(posedge vif.clk);
    if (int'(vif.free_count) != N_SLOTS) begin
      sb.fail($sformatf("free count %0d with every slot free", vif.free_count));
    end
    who  = next_owner++;
    left = N_SLOTS;
    while (left > 0) begin
      count = (left > MAX_RES) ? MAX_RES : left;
      res.reserve(count, 1'b0, head);
      res.walk($urandom_range(N_NXT - 1), head, count, 1'b0, who, slots);
      foreach (slots[i]) all.push_back(slots[i]);
      left -= count;
    end
    repeat (4) @(posedge vif.clk);
    if (vif.free_count != 0) sb.fail("free count not zero with every slot reserved");
    // sb.take() failed on any duplicate, so N_SLOTS distinct slots were handed out.
    if (all.size() != N_SLOTS) sb.fail("integrity: wrong number of slots");
    all.shuffle();
    foreach (all[i]) res.free($urandom_range(N_FREE - 1), all[i], who);
    repeat (4) @(posedge vif.clk);
    if (int'(vif.free_count) != N_SLOTS) sb.fail("free count wrong after the integrity check");
  endtask

  task t_random(int n_iter, int prog_pct);
    int max_count = (N_SLOTS / 2 > MAX_RES) ? MAX_RES : N_SLOTS / 2;
    // The enclosing fork keeps "wait fork" from waiting on the agents' threads.
    fork
      begin
        for (int p = 0; p < N_NXT; p++) begin
          automatic int pp = p;
          fork
            owner(pp, n_iter, (pp % 2 == 0) ? max_count : 2, prog_pct);
          join_none
        end
        wait fork;
      end
    join
  endtask

  task t_fair();
    int who;
    int head;
    int big;
    int slots[$];
    int held[$];
    int n;
    bit big_done;
    int small_done;
    set_quota(N_SLOTS);
    big = (N_SLOTS - 4 > MAX_RES) ? MAX_RES : N_SLOTS - 4;
    // Hold all but two slots.
    who = next_owner++;
    n   = N_SLOTS - 2;
    while (n > 0) begin
      int c = (n > MAX_RES) ? MAX_RES : n;
      res.reserve(c, 1'b0, head);
      res.walk(0, head, c, 1'b0, who, slots);
      foreach (slots[i]) held.push_back(slots[i]);
      n -= c;
    end
    big_done   = 1'b0;
    small_done = 0;
    fork
      begin : big_req
        int h;
        int s[$];
        int w = next_owner++;
        res.reserve(big, 1'b0, h);
        big_done = 1'b1;
        if (small_done != 0) sb.fail("a small reservation passed the large one");
        res.walk(1 % N_NXT, h, big, 1'b0, w, s);
        repeat (10) @(posedge vif.clk);
        foreach (s[i]) res.free(i % N_FREE, s[i], w);
      end
      begin : small_reqs
        // Queued after the large one: they would fit at once but must wait behind it.
        repeat (2) @(posedge vif.clk);
        for (int k = 0; k < 6; k++) begin
          automatic int kk = k;
          fork
            begin
              int h;
              int s[$];
              int w = next_owner++;
              repeat (kk) @(posedge vif.clk);
              res.reserve(1, 1'b0, h);
              if (!big_done) sb.fail("a small reservation was granted before the large one");
              small_done++;
              res.walk(2 % N_NXT, h, 1, 1'b0, w, s);
              res.free(kk % N_FREE, s[0], w);
            end
          join_none
        end
        wait fork;
      end
      begin : release_held
        repeat (40) @(posedge vif.clk);
        held.shuffle();
        foreach (held[i]) begin
          res.free($urandom_range(N_FREE - 1), held[i], who);
          repeat ($urandom_range(8, 2)) @(posedge vif.clk);
        end
      end
    join
    if (small_done != 6) sb.fail("small reservations lost");
  endtask

  task t_quota();
    int q;
    int who;
    int head;
    int slots[$];
    int sp[$];
    bit prog_done;
    bit read_done;
    q = (N_SLOTS / 4 > MAX_RES) ? MAX_RES : N_SLOTS / 4;
    set_quota(q);
    t_random(20, 70);
    // Directed: fill the quota, then a program request and a read request queue.
    who = next_owner++;
    res.reserve(q, 1'b1, head);
    res.walk(0, head, q, 1'b1, who, slots);
    prog_done = 1'b0;
    read_done = 1'b0;
    fork
      begin
        int h;
        res.reserve(1, 1'b1, h);
        prog_done = 1'b1;
        res.walk(1 % N_NXT, h, 1, 1'b1, who, sp);
      end
      begin
        int h;
        int s[$];
        int w = next_owner++;
        @(posedge vif.clk);
        res.reserve(1, 1'b0, h);
        read_done = 1'b1;
        if (!prog_done) sb.fail("read reservation passed a waiting program reservation");
        res.walk(2 % N_NXT, h, 1, 1'b0, w, s);
        res.free(0, s[0], w);
      end
      begin
        repeat (100) @(posedge vif.clk);
        if (prog_done || read_done) sb.fail("reservation granted beyond the program quota");
        res.free(1 % N_FREE, slots[0], who);
      end
    join
    foreach (slots[i]) if (i > 0) res.free(i % N_FREE, slots[i], who);
    res.free(0, sp[0], who);
  endtask

  task t_banks();
    buf_cli_agent cli[N_CLI];
    int per = N_SLOTS / N_CLI;
    int head;
    int who;
    set_quota(N_SLOTS);
    if (per > 8) per = 8;
    for (int i = 0; i < N_CLI; i++) begin
      cli[i] = new(vif, sb, i);
      cli[i].idle_pct = $urandom_range(50);
      who = next_owner++;
      res.reserve(per, 1'b0, head);
      res.walk(i % N_NXT, head, per, 1'b0, who, cli[i].slots);
    end
    fork
      begin
        for (int i = 0; i < N_CLI; i++) begin
          automatic int ii = i;
          fork
            cli[ii].run(3000);
          join_none
        end
        // Reservation traffic on the remaining slots runs at the same time.
        fork
          owner(0, 10, 1, 0);
        join_none
        wait fork;
      end
    join
    for (int i = 0; i < N_CLI; i++) begin
      if (cli[i].reads == 0) sb.fail($sformatf("client %0d made no read", i));
      foreach (cli[i].slots[k]) res.free(k % N_FREE, cli[i].slots[k], sb.owner[cli[i].slots[k]]);
    end
  endtask

  task t_reset();
    buf_cli_agent cli[N_CLI];
    int head;
    set_quota(N_SLOTS / 2);
    for (int i = 0; i < 2; i++) begin
      cli[i] = new(vif, sb, i);
      res.reserve(1, 1'b0, head);
      res.walk(0, head, 1, 1'b0, next_owner++, cli[i].slots);
    end
    fork
      begin : traffic
        fork
          t_random(1000, 50);
          cli[0].run(100000);
          cli[1].run(100000);
        join
      end
      begin
        repeat ($urandom_range(1500, 300)) @(posedge vif.clk);
        #2 vif.rst_n = 1'b0;
      end
    join_any
    disable fork;
    // Reset asserted between clock edges, held for a few cycles.
    idle_all();
    sb.reset();
    repeat (3) @(posedge vif.clk);
    if (vif.res_req_ready || (vif.free_ready != '0) || (vif.rsp_valid != '0)) begin
      sb.fail("outputs active in reset");
    end
    start_agents();
    set_quota(N_SLOTS / 2);
    #1 vif.rst_n = 1'b1;
    wait_init();
    t_random(10, 50);
  endtask

  task t_release();
    int head;
    int who;
    int pslots[$];
    int rslots[$];
    int one[$];
    bit prog_done;
    set_quota(N_SLOTS);
    repeat (2) @(posedge vif.clk);
    if (int'(vif.prog_room) != N_SLOTS - MAX_RD) begin
      sb.fail(
          $sformatf(
          "program room %0d with quota %0d, expected %0d", vif.prog_room, N_SLOTS, N_SLOTS - MAX_RD
          ));
    end
    // Fill the quota in force with program chains.
    who = next_owner++;
    for (int left = N_SLOTS - MAX_RD; left > 0;) begin
      int c = (left > MAX_RD) ? MAX_RD : left;
      int s[$];
      res.reserve(c, 1'b1, head);
      res.walk(0, head, c, 1'b1, who, s);
      foreach (s[i]) pslots.push_back(s[i]);
      left -= c;
    end
    repeat (2) @(posedge vif.clk);
    if (vif.prog_room != 0) sb.fail("program room not zero with the quota full");
    // The largest read still fits (the agent fails a request that fits and waits); a program
    // then waits until a program slot is freed.
    res.reserve(MAX_RD, 1'b0, head);
    res.walk(0, head, MAX_RD, 1'b0, who, rslots);
    prog_done = 1'b0;
    fork
      begin
        res.reserve(1, 1'b1, head);
        prog_done = 1'b1;
        res.walk(1 % N_NXT, head, 1, 1'b1, who, one);
      end
      begin
        repeat (50) @(posedge vif.clk);
        if (prog_done) sb.fail("program granted beyond the quota in force");
        res.free(0, pslots.pop_front(), who);
      end
    join
    res.release_chain(who, rslots);
    foreach (pslots[i]) res.free(i % N_FREE, pslots[i], who);
    res.free(0, one[0], who);
    // Releases of chains of every length.
    for (int c = 1; c <= MAX_RD; c++) begin
      int s[$];
      res.reserve(c, 1'b0, head);
      res.walk(c % N_NXT, head, c, 1'b0, who, s);
      repeat ($urandom_range(5)) @(posedge vif.clk);
      res.release_chain(who, s);
    end
  endtask

  task run();
    string scenario;
    if (!$value$plusargs("test=%s", scenario)) scenario = name;
    // A falling reset edge before the first clock edge resets every flop from its random
    // initial state.
    vif.rst_n = 1'b1;
    #1 vif.rst_n = 1'b0;
    idle_all();
    start_agents();
    set_quota(N_SLOTS);
    reset_dut();
    set_quota(N_SLOTS);
    case (scenario)
      "buf_fair":    t_fair();
      "buf_quota":   t_quota();
      "buf_random":  t_random(60, 50);
      "buf_banks":   t_banks();
      "buf_reset":   t_reset();
      "buf_release": t_release();
      default:       sb.fail($sformatf("unknown test %s", scenario));
    endcase
    check_integrity();
    $display("%s: %0d cycles, %0d reservations granted", name, vif.cycle, res.order.size());
  endtask
endclass
