// idn_test_tplus1: t and t+1 bit errors per sector at strength t (+t=<n>), anywhere, in the
// parity, in the last partial lane beat (with the rest in the parity) and half in the parity
// and half in the last lane block; at t = 4 also a t+1 pattern that the BCH decoder takes for
// t errors elsewhere (found with the reference decoder: a miscorrection that only the CRC or
// the address tag can catch). Pages on both planes of two dies are read whole with read
// retry off. Expected outcomes come from the reference model, which decodes every sector
// above t with the reference decoder: a t+1 sector completes uncorrectable in the result
// mask and is not written to host memory, its codec result (unit probe) is never clean or
// corrected and equals the reference decoder's reason. A second read of only the t sectors
// completes OK with their corrected-bit counts.
// Above t = 4 the same sectors (pattern 6) take a t+1 pattern from a fixed-seed search with
// the reference decoder (idn_ref_model::search_tplus1, +mis_tries=<n> patterns in all,
// default 4000, at most 1000 per sector); random t+1 patterns are miscorrected with a
// probability of about (n'/2^m)^t / t! (the locator must split into t roots among the n'
// stored positions), far too small to find one at t = 17 and above, so a sector where the
// search found none takes a codeword pattern instead (idn_ref_model::codeword_pattern: a
// BCH codeword less t of its bits, which the decoder corrects by t bits into a codeword
// whose CRC field does not match its data). Either is a miscorrection of the BCH decoder that
// only the CRC can catch; the test plants at least one and reports the t+1 patterns tried
// and found.
class idn_test_tplus1 extends idn_test_base;
  int unsigned t;
  int unsigned n_miscorr_planted;
  int unsigned mis_budget = 4000;
  int unsigned n_tried, n_found, n_cw;

  function new(idn_env env);
    super.new(env);
  endfunction

  // Pattern k of a sector: count, area (0 anywhere, 1 parity, 3 parity and last lane block,
  // 4 last partial beat then parity, 5 miscorrection search).
  task plant(idn_cmd p, int unsigned b, int unsigned k, output bit ok);
    int unsigned pl = b / IDN_SPP_MAX;
    int unsigned i = b % IDN_SPP_MAX;
    int unsigned a = idn_area_bytes(CFG, t);
    int unsigned lb = idn_ref_model::last_beat_bits(t);
    int unsigned n, nlb;
    ok = 1;
    case (k % 8)
      0: n = t;
      1: n = t + 1;
      2: n = t;
      3: n = t + 1;
      4: n = t;
      5: n = t + 1;
      6: n = t + 1;
      default: n = t + 1;
    endcase
    case (k % 8)
      0, 1: env.refm.inject_errors(p.die, pl, p.block, p.page, i, n, t, 0);
      2, 3: env.refm.inject_errors(p.die, pl, p.block, p.page, i, n, t, 1);
      4, 5: begin
        nlb = (n < lb) ? n : lb;
        env.refm.inject_errors(p.die, pl, p.block, p.page, i, nlb, t, 4);
        if (n > nlb) env.refm.inject_errors(p.die, pl, p.block, p.page, i, n - nlb, t, 1);
      end
      6: begin
`ifdef IDN_ENV_HAVE_REF
        int unsigned pos[$];
        int unsigned tries = 0;
        if (t <= 4)
          tries = env.refm.find_miscorrection(
              p.die, pl, p.block, p.page, i, n, 0, 8 * a, 6000, pos
          );
        if (t > 4) begin
          int unsigned tried, nt = (mis_budget > 1000) ? 1000 : mis_budget;
          bit found = 0;
          if (nt != 0) found = env.refm.search_tplus1(t, nt, pos, tried);
          else tried = 0;
          mis_budget -= tried;
          n_tried += tried;
          if (found) begin
            n_found++;
            idn_env_log::info(
                "test", $sformatf(
                "t %0d sector %0d: miscorrecting t+1 pattern found in %0d tries", t, b, tried));
          end else begin
            env.refm.codeword_pattern(t, pos);
            n = pos.size();
            n_cw++;
            idn_env_log::info("test", $sformatf(
                              "t %0d sector %0d: no t+1 pattern in %0d tries; codeword pattern %s",
                              t,
                              b,
                              tried,
                              $sformatf(
                                  "of %0d bit errors", n
                              )
                              ));
          end
          env.refm.inject_at(p.die, pl, p.block, p.page, i, pos, t);
          n_miscorr_planted++;
        end else if (tries != 0) begin
          env.refm.inject_at(p.die, pl, p.block, p.page, i, pos, t);
          n_miscorr_planted++;
          idn_env_log::info(
              "test", $sformatf(
              "t %0d sector %0d: miscorrecting %0d-error pattern found in %0d tries", t, b, n, tries
              ));
        end else env.refm.inject_errors(p.die, pl, p.block, p.page, i, n, t, 0);
`else
        env.refm.inject_errors(p.die, pl, p.block, p.page, i, n, t, 0);
`endif
      end
      default: env.refm.inject_errors(p.die, pl, p.block, p.page, i, n, t, 3);
    endcase
    ok = (n <= t);
  endtask

  task body();
    logic [1:0] planes = CFG.PLANES > 1 ? 2'b11 : 2'b01;
    idn_cmd p[2], r;
    logic [31:0] ok_mask[2];
    int unsigned k = 0;
    int unsigned dies[2] = '{0, NUM_DIES - 1};
    if (!$value$plusargs("t=%d", t)) t = CFG.T_MAX;
    void'($value$plusargs("mis_tries=%d", mis_budget));
    foreach (p[j]) begin
      p[j] = mk(IDN_OPC_PROGRAM, dies[j], planes, 12 + j, 3, '0, t);
      env.fw.submit(p[j], j);
    end
    foreach (p[j]) wait_done(p[j]);
    foreach (p[j]) begin
      ok_mask[j] = '0;
      for (int b = 0; b < 32; b++) begin
        bit ok;
        if (!p[j].sect_mask[b]) continue;
        plant(p[j], b, k, ok);
        if (ok) ok_mask[j][b] = 1;
        k++;
      end
    end
    // Both pages read at once: sectors of both dies interleave in the codec.
    foreach (p[j]) begin
      r = mk(IDN_OPC_READ, p[j].die, planes, p[j].block, p[j].page, '0, t);
      env.fw.submit(r, 2 + j);
    end
    env.fw.wait_idle();
    foreach (p[j]) begin
      r = mk(IDN_OPC_READ, p[j].die, planes, p[j].block, p[j].page, ok_mask[j], t);
      do_cmd(r, j);
    end
    env.fw.wait_idle();
    idn_env_log::info("test", $sformatf(
                      "t %0d: %0d codec results above t checked, %0d miscorrections caught %s",
                      t,
                      env.sb.n_tplus_checked,
                      env.sb.n_miscorr_caught,
                      $sformatf(
                          "(%0d miscorrecting patterns planted)", n_miscorr_planted
                      )
                      ));
    if (t > 4) begin
      idn_env_log::info("test", $sformatf(
                        "t %0d: %0d t+1 patterns tried, %0d miscorrecting found; %0d %s",
                        t,
                        n_tried,
                        n_found,
                        n_cw,
                        "codeword patterns planted"
                        ));
      if (n_miscorr_planted == 0) idn_env_log::err("test", "no miscorrecting pattern planted");
    end
    if (env.sb.n_tplus_checked == 0)
      idn_env_log::err("test", "no codec result of a sector above t was checked");
    if (n_miscorr_planted != 0 && env.sb.n_miscorr_caught < n_miscorr_planted)
      idn_env_log::err("test", $sformatf(
                       "%0d miscorrecting patterns planted, %0d caught by CRC or address tag",
                       n_miscorr_planted,
                       env.sb.n_miscorr_caught
                       ));
  endtask
endclass
