// idn_test_tswitch: t changes between back-to-back sectors while earlier sectors are still
// in the solver. Pages are programmed at different t on the same die and on dies of both
// channels (t cycles through T_MIN, T_MAX and values between); every stored sector gets bit
// errors (t, t/2, 1 or t+1, the t+1 ones in a few sectors). The reads of all pages are then
// put on the rings in one batch (one doorbell per ring), alternating t from one command to
// the next on one die and across dies, so decode jobs of different t follow each other into
// the codec. A second batch repeats it with single-sector reads (t changes every sector).
// Expected completions, corrected-bit counts and host data from the reference model.
// Back half (unit probe): sectors of different t must be in flight at once among the key
// equation solvers and among the Chien engines where the configuration has more than one of
// them, and in the solvers and Chien engines together in any case (at least one cycle with
// two distinct t); every sector a solver or Chien engine takes carries the tag, sector and
// t of the decode job accepted for its slot, and every take has its release.
class idn_test_tswitch extends idn_test_base;
  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.backpressure(80);
  endfunction

  function void check_back_half();
    string kn[3] = '{"key equation solvers", "Chien engines", "solvers and Chien engines"};
    int unsigned neng[2] = '{CFG.NUM_SOLVERS, CFG.NUM_LANES};
    int unsigned nbad = 0, nk[2];
    foreach (idn_unit_probe::bjob[i]) begin
      idn_unit_probe::bjob_t b = idn_unit_probe::bjob[i];
      int j;
      nk[b.kind]++;
      if (b.cyc_out < 0 && nbad++ < 5)
        idn_env_log::err("test", $sformatf(
                         "%s %0d: tag %0d sector %0d (slot %0d) never left",
                         b.kind ? "Chien engine" : "solver",
                         b.idx,
                         b.tag,
                         b.sect,
                         b.slot
                         ));
      // The decode job accepted last for this slot before the take.
      for (j = idn_unit_probe::djob.size() - 1; j >= 0; j--)
      if (idn_unit_probe::djob[j].slot == b.slot && idn_unit_probe::djob[j].cyc <= b.cyc_in) break;
      if (j < 0) begin
        if (nbad++ < 5)
          idn_env_log::err("test", $sformatf(
                           "slot %0d in the back half without a decode job", b.slot));
      end else if (idn_unit_probe::djob[j].tag != b.tag || idn_unit_probe::djob[j].sect != b.sect ||
                   idn_unit_probe::djob[j].t != b.t) begin
        if (nbad++ < 5)
          idn_env_log::err("test", $sformatf(
                           "slot %0d: %s %0d has tag %0d sector %0d t %0d, its job tag %0d %s",
                           b.slot,
                           b.kind ? "Chien engine" : "solver",
                           b.idx,
                           b.tag,
                           b.sect,
                           b.t,
                           idn_unit_probe::djob[j].tag,
                           $sformatf(
                               "sector %0d t %0d",
                               idn_unit_probe::djob[j].sect,
                               idn_unit_probe::djob[j].t
                           )
                           ));
      end
    end
    if (idn_unit_probe::n_bjob_err != 0)
      idn_env_log::err("test", $sformatf(
                       "%0d back-half takes of a slot already in flight or releases without take",
                       idn_unit_probe::n_bjob_err
                       ));
    idn_env_log::info("test", $sformatf(
                      "back half: %0d solver and %0d Chien sectors; cycles with two or more t %s",
                      nk[0],
                      nk[1],
                      $sformatf(
                          "in flight: %0d in the solvers, %0d in the Chien engines, %0d in both",
                          idn_unit_probe::bmix[0],
                          idn_unit_probe::bmix[1],
                          idn_unit_probe::bmix[2]
                      )
                      ));
    for (int k = 0; k < 3; k++) begin
      if (k < 2 && neng[k] < 2) continue;
      if (idn_unit_probe::bmix[k] == 0)
        idn_env_log::err("test", $sformatf("never two different t in flight in the %s", kn[k]));
      else idn_env_log::info("test", $sformatf("%s, first: %s", kn[k], idn_unit_probe::bmix_ex[k]));
    end
  endfunction

  function int unsigned t_of(int unsigned j);
    int unsigned span = CFG.T_MAX - CFG.T_MIN;
    case (j % 4)
      0: return CFG.T_MIN;
      1: return CFG.T_MAX;
      2: return CFG.T_MIN + span / 3;
      default: return CFG.T_MIN + (2 * span) / 3 + 1;
    endcase
  endfunction

  task body();
    localparam int unsigned NPG = 4;  // pages per die
    int unsigned ndie = (NUM_DIES >= 8) ? 8 : NUM_DIES;
    int unsigned die_of[$];
    idn_cmd p[$], r;
    logic [1:0] planes = CFG.PLANES > 1 ? 2'b11 : 2'b01;
    int unsigned k = 0;
    fast_nand();
    idn_unit_probe::max_keep = 1_000_000;
    idn_unit_probe::djob.delete();
    idn_unit_probe::bclear();
    // Dies spread over the channels: d * NUM_DIES / ndie.
    for (int d = 0; d < ndie; d++) die_of.push_back(d * (NUM_DIES / ndie));
    foreach (die_of[d]) begin
      for (int g = 0; g < NPG; g++) begin
        idn_cmd c = mk(IDN_OPC_PROGRAM, die_of[d], planes, 40, g, '0, t_of(d + g));
        env.fw.submit(c, d % 4);
        p.push_back(c);
      end
    end
    env.fw.wait_idle();
    foreach (p[j]) begin
      int unsigned t = p[j].t;
      for (int b = 0; b < 32; b++) begin
        int unsigned n;
        if (!p[j].sect_mask[b]) continue;
        case (k % 5)
          0: n = t;
          1: n = t / 2;
          2: n = 1;
          3: n = (k % 15 == 3) ? t + 1 : t;
          default: n = (t > 1) ? t - 1 : t;
        endcase
        env.refm.inject_errors(p[j].die, b / IDN_SPP_MAX, p[j].block, p[j].page, b % IDN_SPP_MAX, n,
                               t, (k % 3 == 0) ? 1 : 0);
        k++;
      end
    end
    // Batch 1: whole pages, page-major order so that consecutive commands change t and die.
    for (int g = 0; g < NPG; g++) begin
      foreach (die_of[d]) begin
        idn_cmd c = p[d*NPG+g];
        r = mk(IDN_OPC_READ, c.die, planes, c.block, c.page, '0, c.t);
        env.fw.submit(r, d % 4, -1, 0);
      end
    end
    for (int q = 0; q < 4; q++) env.fw.doorbell(q);
    env.fw.wait_idle();
    // Batch 2: one sector per command, t changing every command, on one die and two dies.
    for (int s = 0; s < 2 * SPP; s++) begin
      for (int g = 0; g < NPG; g++) begin
        for (int d = 0; d < 2 && d < ndie; d++) begin
          idn_cmd c = p[d*NPG+g];
          int unsigned b = (s / SPP) * IDN_SPP_MAX + s % SPP;
          if (!c.sect_mask[b]) continue;
          r = mk(IDN_OPC_READ, c.die, planes, c.block, c.page, 32'(1) << b, c.t);
          env.fw.submit(r, d % 4, -1, 0);
        end
      end
      for (int q = 0; q < 4; q++) env.fw.doorbell(q);
    end
    env.fw.wait_idle();
    check_back_half();
  endtask
endclass
