// chan_prog_free: program slots are freed as their data leaves the buffer. Programs run one
// at a time on every die: two-plane full pages (one chain per plane), single-plane full
// pages, random sector masks with holes (change write column, then with its opcode entry
// disabled: FFh fills), random t; then a cache program chain of four two-plane pages; then
// random traffic of the same kinds with buffer and free-port back-pressure. A monitor
// records every buffer read of a program slot, every free and every confirm command on the
// PHY pins (11h, 10h, 15h; each belongs to the program whose slot was read last, one data
// input at a time). Checks: each slot is freed once, after every word of its area was read
// and after the last word's response (buffer latency); without back-pressure, in every
// plane with two or more selected sectors, the first sector's slot is freed before the
// plane's confirm command. Data in the die, events and frees are checked as in every
// program. The mean lead of a plane's first free over its confirm is reported.
class idn_chan_test_prog_free extends idn_chan_test;
  idn_chan_op_rec progs[$];
  idn_chan_op_rec own[int];  // slot -> program holding it
  int unsigned nrd[int];  // words read from the slot since it was handed out
  longint last_rd[int];  // cycle of the slot's last read request
  longint t_free[int][int];  // per program id: slot -> free cycle
  longint t_conf[int][$];  // per program id: confirm cycles, plane order
  idn_chan_op_rec last_owner;
  int unsigned n_chk, n_lead;
  real lead_sum;
  bit chk_order;

  function new(idn_chan_env env);
    super.new(env);
  endfunction

  function bit freed(idn_chan_op_rec r, int s);
    if (!t_free.exists(r.id)) return 0;
    return t_free[r.id].exists(s);
  endfunction

  function int unsigned words(idn_chan_op_rec r);
    int unsigned wb = CFG.AXI_DW / 8;
    return (idn_area_bytes(CFG, r.op.t) + wb - 1) / wb;
  endfunction

  function void sample ();
    buf_req_t q = env.vif.buf_req;
    idn_free_req_t f = env.vif.free;
    phy_req_t p = env.phy.vif.req;
    byte unsigned c;
    // Slots of programs presented this cycle.
    foreach (progs[i]) begin
      if (!progs[i].presented) continue;
      foreach (progs[i].slots[k]) begin
        int s = int'(progs[i].slots[k]);
        if (!own.exists(s) && !freed(progs[i], s)) begin
          own[s] = progs[i];
          nrd[s] = 0;
        end
      end
    end
    if (env.vif.buf_req_valid && env.vif.buf_req_ready && !q.we && own.exists(int'(q.slot))) begin
      nrd[int'(q.slot)]++;
      last_rd[int'(q.slot)] = env.cyc;
      last_owner = own[int'(q.slot)];
    end
    if (env.vif.free_valid && env.vif.free_ready) begin
      int s = int'(f.slot);
      if (!own.exists(s)) begin
        env.err($sformatf("free of slot %0d, which no program of the test holds", s));
      end else begin
        idn_chan_op_rec r = own[s];
        if (nrd[s] != words(r))
          env.err($sformatf(
                  "%s: slot %0d freed after %0d of its %0d words were read",
                  r.str(),
                  s,
                  nrd[s],
                  words(
                      r
                  )
                  ));
        else if (env.cyc <= last_rd[s] + env.bufm.lat)
          env.err($sformatf(
                  "%s: slot %0d freed %0d cycles after its last read request %s",
                  r.str(),
                  s,
                  env.cyc - last_rd[s],
                  "(before the response)"
                  ));
        t_free[r.id][s] = env.cyc;
        own.delete(s);
        nrd.delete(s);
      end
    end
    // Confirm commands on the pins.
    c = p.dq[0];
    if (p.cle && p.we[0] && last_owner != null &&
        (c == ctl.opt[IDN_OPT_PROG_2].code || c == ctl.opt[IDN_OPT_PROG_2PLANE].code ||
         c == ctl.opt[IDN_OPT_CACHE_PROG].code))
      t_conf[last_owner.id].push_back(env.cyc);
  endfunction

  task monitor();
    forever begin
      @(negedge env.vif.clk);
      #2;
      if (env.vif.rst_n) sample ();
    end
  endtask

  // After a program retired: every slot freed, and each multi-sector plane's first slot
  // freed before its confirm.
  function void check(idn_chan_op_rec r);
    int unsigned np = 0;
    foreach (r.slots[k])
    if (!freed(r, int'(r.slots[k])))
      env.err($sformatf("%s: slot %0d not freed", r.str(), r.slots[k]));
    for (int p = 0; p < 2; p++) begin
      int first = -1;
      int unsigned n = 0;
      longint tc;
      if (!r.op.plane_mask[p]) continue;
      foreach (r.slots[k]) begin
        if (r.planes[k] != p) continue;
        if (first < 0) first = k;
        n++;
      end
      if (first < 0) continue;
      if (!t_conf.exists(r.id) || np >= t_conf[r.id].size()) begin
        env.err($sformatf("%s: no confirm command seen for plane %0d", r.str(), p));
        return;
      end
      tc = t_conf[r.id][np];
      np++;
      if (n < 2 || !chk_order || !freed(r, int'(r.slots[first]))) continue;
      n_chk++;
      if (t_free[r.id][int'(r.slots[first])] >= tc) begin
        env.err($sformatf(
                "%s: plane %0d: first slot %0d freed %0d cycles after the confirm",
                r.str(),
                p,
                r.slots[first],
                t_free[r.id][int'(r.slots[first])] - tc
                ));
      end else begin
        n_lead++;
        lead_sum += real'(tc - t_free[r.id][int'(r.slots[first])]);
      end
    end
  endfunction

  task run_set(idn_chan_op_rec w[$]);
    foreach (w[i]) begin
      progs.push_back(w[i]);
      env.issue(w[i]);
    end
    env.wait_idle();
    foreach (w[i]) check(w[i]);
  endtask

  virtual task body();
    idn_chan_op_rec w[$];
    fork
      monitor();
    join_none
    chk_order = 1;
    // One program at a time on each die.
    for (int n = 0; n < 4 * ND; n++) begin
      logic [1:0] pm;
      idn_smask_t m;
      int unsigned t = $urandom_range(CFG.T_MAX, CFG.T_MIN);
      case (n % 4)
        0: pm = 2'b11;
        1: pm = 2'b01 << $urandom_range(1);
        default: pm = ($urandom_range(1) == 1) ? 2'b11 : (2'b01 << $urandom_range(1));
      endcase
      m = smask_of(pm, n % 4 >= 2);
      if (n == 3 * ND) begin
        ctl.opt[IDN_OPT_CHG_WCOL].en = 1'b0;
        apply();
      end
      w = {mk_prog(n % ND, pm, 30 + n, n, m, t)};
      run_set(w);
    end
    ctl.opt[IDN_OPT_CHG_WCOL].en = 1'b1;
    apply();
    // A cache program chain of two-plane pages.
    env.max_out = 2;
    w.delete();
    for (int n = 0; n < 4; n++) begin
      idn_chan_op_rec r = mk_prog(1 % ND, 2'b11, 70, n, smask_of(2'b11, 1'b0));
      r.op.cache = (n < 3);
      w.push_back(r);
    end
    run_set(w);
    // Random traffic with back-pressure: frees after the reads only.
    chk_order = 0;
    random_backpressure(40);
    w.delete();
    for (int n = 0; n < 3 * ND; n++) begin
      logic [1:0] pm = ($urandom_range(1) == 1) ? 2'b11 : (2'b01 << $urandom_range(1));
      w.push_back(mk_prog(
                  n % ND,
                  pm,
                  80 + n,
                  n,
                  smask_of(
                      pm, $urandom_range(1)
                  ),
                  $urandom_range(
                      CFG.T_MAX, CFG.T_MIN)
                  ));
    end
    run_set(w);
    if (n_lead == 0) env.err("no plane checked for its first free before the confirm");
    $display("IDN-MEASURE chan_prog_free: %0d planes checked, first slot freed %0.1f cycles %s",
             n_chk, (n_lead == 0) ? 0.0 : lead_sum / real'(n_lead),
             "before the plane's confirm on average");
  endtask
endclass
