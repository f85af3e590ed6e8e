// idn_scoreboard: end-to-end checks of the block against the reference model. It watches
// every AXI transaction of the memory model: reads only from submission rings and program
// buffers, writes only into read buffers of running commands and into completion rings (at
// the ring's tail, with the right phase). It checks the ordering rules: a completion's AW
// only after the write responses of all the command's data and no data write after it; the
// completion interrupt rises only after completion write responses (never more rises than
// flagged completions answered). check_cpl() compares a reaped completion with the
// prediction and the read buffer byte by byte, and checks the flash after a program.
class idn_scoreboard extends idn_mem_listener;
  typedef struct {
    longint lo;
    longint hi;
  } rng_t;

  string name = "sb";
  idn_ref_model refm;
  idn_cov cov;
  idn_axi_mem mem;
  virtual idn_env_if evif;
  rng_t sq_rng[4];
  rng_t cq_rng[4];
  int unsigned cq_n[4];
  int unsigned cq_next[4];
  bit cq_wphase[4];
  idn_cmd line_rd[longint];  // 64-byte line -> read command whose buffer it is
  idn_cmd line_pg[longint];  // 64-byte line -> program command whose buffer it is
  idn_cmd active[int];  // by tag
  idn_cmd cq_cmd[longint];  // completion entry address -> command
  int unsigned irq_b_count;
  int unsigned irq_rises;
  int unsigned n_cpl, n_checked_bytes;
  int unsigned fetch_desc[4];  // descriptors fetched per submission ring
  int unsigned n_fetch[4];  // descriptor fetch bursts per ring
  int unsigned max_fetch_desc;  // largest descriptor fetch burst
  int unsigned n_tplus_checked;  // codec results of sectors above t checked (unit probe)
  int unsigned n_miscorr_caught;  // of them: miscorrections caught by the CRC or the tag
  int unsigned expect_err_irq;  // error interrupts the test provokes on purpose
  bit allow_stray = 0;  // reset under traffic: writes of discarded commands may land
  int unsigned n_cb;  // copyback completions checked
  int unsigned n_cb_flash;  // of them: destination pages checked on the die

  function new(idn_ref_model refm, idn_cov cov);
    this.refm = refm;
    this.cov  = cov;
  endfunction

  function void err(string msg);
    idn_env_log::err(name, msg);
  endfunction

  function void set_rings(int unsigned r, longint sqb, int unsigned sqn, longint cqb,
                          int unsigned cqn);
    sq_rng[r].lo = sqb;
    sq_rng[r].hi = sqb + 64 * sqn;
    cq_rng[r].lo = cqb;
    cq_rng[r].hi = cqb + 16 * cqn;
    cq_n[r] = cqn;
    cq_next[r] = 0;
    cq_wphase[r] = 1;
  endfunction

  function int in_rng(const ref rng_t r[4], input longint a);
    for (int i = 0; i < 4; i++) if (a >= r[i].lo && a < r[i].hi) return i;
    return -1;
  endfunction

  // The scatter list of an accumulate-only read or a parity program is ignored: its lines
  // are not a buffer, so any access to them is an error.
  function void add_cmd(idn_cmd c);
    active[c.tag] = c;
    if (c.no_host()) return;
    foreach (c.seg[j]) begin
      for (int unsigned l = 0; l < c.seg[j].len; l++) begin
        longint ln = (c.seg[j].addr >> 6) + l;
        if (c.is_rd()) line_rd[ln] = c;
        if (c.is_pg()) line_pg[ln] = c;
      end
    end
  endfunction

  function void drop_cmd(idn_cmd c);
    foreach (c.seg[j]) begin
      for (int unsigned l = 0; l < c.seg[j].len; l++) begin
        longint ln = (c.seg[j].addr >> 6) + l;
        if (line_rd.exists(ln) && line_rd[ln] == c) line_rd.delete(ln);
        if (line_pg.exists(ln) && line_pg[ln] == c) line_pg.delete(ln);
      end
    end
    if (active.exists(c.tag) && active[c.tag] == c) active.delete(c.tag);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Memory model hooks
  // ---------------------------------------------------------------------------------------
  virtual function void on_ar(longint addr, int unsigned bytes, logic [1:0] resp, longint cyc);
    cov.sample_axi(0, resp);
    if (in_rng(sq_rng, addr) >= 0) begin
      int r = in_rng(sq_rng, addr);
      if (in_rng(sq_rng, addr + bytes - 1) != r)
        err($sformatf("descriptor fetch at %h, %0d bytes, leaves its ring", addr, bytes));
      fetch_desc[r] += bytes / 64;
      n_fetch[r]++;
      if (bytes / 64 > max_fetch_desc) max_fetch_desc = bytes / 64;
      return;
    end
    for (longint ln = addr >> 6; ln <= (addr + bytes - 1) >> 6; ln++)
    if (!line_pg.exists(ln) && !allow_stray) begin
      err($sformatf("read at %h (%0d bytes) outside rings and program buffers", addr, bytes));
      return;
    end
  endfunction

  virtual function void on_aw(longint addr, int unsigned bytes, longint cyc);
    idn_cmd last = null;
    if (in_rng(cq_rng, addr) >= 0) return;
    for (longint ln = addr >> 6; ln <= (addr + bytes - 1) >> 6; ln++) begin
      idn_cmd c;
      if (!line_rd.exists(ln)) begin
        if (!allow_stray)
          err($sformatf(
              "write at %h (%0d bytes) outside read buffers and completion rings", addr, bytes));
        return;
      end
      c = line_rd[ln];
      if (c == last) continue;
      last = c;
      if (c.cpl_aw_cyc > 0 && c.data_aw_after < 0) begin
        c.data_aw_after = cyc;
        err($sformatf("%s: data write at %h after its completion write", c.str(), addr));
      end
      c.data_writes++;
    end
  endfunction

  virtual function void on_wdata(longint addr, int unsigned bytes, longint wlo, longint whi,
                                 logic [1:0] resp, longint aw_cyc, longint cyc);
    int r = in_rng(cq_rng, addr);
    if (r < 0 || wlo < 0) return;
    if (resp != IDN_AXI_OKAY) return;
    if (wlo % 16 != 0 || whi % 16 != 0)
      err($sformatf("completion write %h..%h not whole 16-byte entries", wlo, whi));
    for (longint a = wlo; a < whi; a += 16) begin
      int unsigned idx = (a - cq_rng[r].lo) / 16;
      int unsigned tag = mem.rd8(a);
      bit ph = mem.rd8(a + 15) [7];
      idn_cmd c;
      if (idx != cq_next[r])
        err($sformatf("CQ%0d entry %0d written, tail %0d expected", r, idx, cq_next[r]));
      if (ph != cq_wphase[r])
        err($sformatf("CQ%0d entry %0d phase %0d, %0d expected", r, idx, ph, cq_wphase[r]));
      cq_next[r] = idx + 1;
      if (cq_next[r] == cq_n[r]) begin
        cq_next[r]   = 0;
        cq_wphase[r] = !cq_wphase[r];
        cov.sample_wrap(r);
      end
      if (!active.exists(tag)) begin
        if (!allow_stray)
          err($sformatf("CQ%0d entry %0d for tag %0d, which is not running", r, idx, tag));
        continue;
      end
      c = active[tag];
      c.cpl_aw_cyc = aw_cyc;
      cq_cmd[a] = c;
      if (c.data_b_last >= aw_cyc)
        err($sformatf(
            "%s: completion AW at %0d before a data write response at %0d",
            c.str(),
            aw_cyc,
            c.data_b_last
            ));
      if (c.data_writes != 0)
        err($sformatf("%s: completion AW with %0d data writes unanswered", c.str(), c.data_writes));
    end
  endfunction

  virtual function void on_b(longint addr, int unsigned bytes, logic [1:0] resp, longint aw_cyc,
                             longint cyc);
    idn_cmd last = null;
    cov.sample_axi(1, resp);
    if (in_rng(cq_rng, addr) >= 0) begin
      for (longint a = addr; a < addr + bytes; a += 16) begin
        if (!cq_cmd.exists(a)) continue;
        if (cq_cmd[a].flags[IDN_FLAG_IRQ]) irq_b_count++;
        cq_cmd.delete(a);
      end
      return;
    end
    for (longint ln = addr >> 6; ln <= (addr + bytes - 1) >> 6; ln++) begin
      idn_cmd c;
      if (!line_rd.exists(ln)) continue;
      c = line_rd[ln];
      if (c == last) continue;
      last = c;
      if (c.data_writes != 0) c.data_writes--;
      c.data_b_last = cyc;
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Completion check
  // ---------------------------------------------------------------------------------------
  function void check_cpl(idn_cmd c, const ref byte unsigned e[16]);
    idn_status_e st = idn_status_e'(e[1]);
    logic [31:0] result = {e[7], e[6], e[5], e[4]};
    logic [31:0] erased = {e[11], e[10], e[9], e[8]};
    int unsigned tot = {e[13], e[12]};
    int unsigned mx = e[14];
    bit st_ok;
    n_cpl++;
    c.cpl  = e;
    c.done = 1;
    cov.sample_cpl(c, e[1], e[3]);
    st_ok = (st == c.exp_status);
    if (c.any_status) foreach (c.alt_status[i]) if (st == c.alt_status[i]) st_ok = 1;
    if (!st_ok)
      err($sformatf(
          "%s: status %0d (%s), %0d (%s) expected",
          c.str(),
          e[1],
          st.name(),
          c.exp_status,
          c.exp_status.name()
          ));
    if (e[2] != c.ring) err($sformatf("%s: sq %0d in the completion", c.str(), e[2]));
    if (e[15][6:0] != 0) err($sformatf("%s: reserved bits %02h", c.str(), e[15]));
    if (st_ok && !c.any_status) begin
      if (c.chk_retries && e[3] != c.exp_retries)
        err($sformatf("%s: retries %0d, %0d expected", c.str(), e[3], c.exp_retries));
      if (c.chk_result && result != c.exp_result)
        err($sformatf("%s: result %08h, %08h expected", c.str(), result, c.exp_result));
      if (c.chk_result && (c.is_rd() || c.is_cb()) && !c.is_raw() && erased != c.exp_erased)
        err($sformatf("%s: erased mask %08h, %08h expected", c.str(), erased, c.exp_erased));
      if (c.chk_cbits && (c.opc == IDN_OPC_READ || c.is_cb()) &&
          (tot != c.exp_tot || mx != c.exp_max))
        err($sformatf(
            "%s: corrected bits %0d (max %0d), %0d (max %0d) expected",
            c.str(),
            tot,
            mx,
            c.exp_tot,
            c.exp_max
            ));
    end
    if (c.is_rd() && c.chk_data) check_buf(c);
    if ((c.opc == IDN_OPC_READ || c.is_cb()) && !c.any_status) check_sres(c);
    if (c.is_pg() && st == IDN_ST_OK && c.exp_status == IDN_ST_OK) refm.check_flash(c);
    if (c.is_pg() && st == IDN_ST_XOR_POISONED) check_no_program(c);
    if (c.is_cb()) check_cb(c, st);
    drop_cmd(c);
  endfunction

  // Sector results of a read at the codec boundary (unit probe): a sector with more than t
  // errors at the first attempt never has a clean or corrected first result, and its result
  // is the one the reference decoder predicts; a sector that ends uncorrectable never has a
  // clean or corrected result in any attempt.
  function void check_sres(idn_cmd c);
    idn_unit_probe::sres_t q[$];
    idn_unit_probe::results(c.tag, c.submit_cyc, evif.ccyc, q);
    for (int b = 0; b < 32; b++) begin
      int unsigned ds = idn_ref_model::dense(b);
      int nres = 0;
      if (!c.sect_mask[b] || !c.never_good[b]) continue;
      foreach (q[j]) begin
        bit good;
        if (q[j].sect != ds) continue;
        good = q[j].res inside {IDN_SR_CLEAN, IDN_SR_CORRECTED};
        nres++;
        n_tplus_checked++;
        if (good && (nres == 1 || c.exp_result[b]))
          err($sformatf(
              "%s: sector %0d with %0d errors (t %0d) has codec result %s (attempt %0d)",
              c.str(),
              b,
              c.inj_err[b],
              c.t,
              q[j].res.name(),
              nres
              ));
        if (nres == 1 && c.exp_sres[b] >= 0 && int'(q[j].res) != c.exp_sres[b]) begin
          idn_sres_e er = idn_sres_e'(c.exp_sres[b]);
          err($sformatf(
              "%s: sector %0d with %0d errors: codec result %s, the reference decoder gives %s",
              c.str(),
              b,
              c.inj_err[b],
              q[j].res.name(),
              er.name()
              ));
        end
        if (nres == 1 && q[j].res inside {IDN_SR_UNC_CRC, IDN_SR_UNC_ATAG}) begin
          n_miscorr_caught++;
          cov.sample_event(idn_cov::EV_MISCORR_CAUGHT);
        end
      end
      if (nres == 0 && (c.exp_status == IDN_ST_OK || c.exp_status == IDN_ST_UNCORR))
        err($sformatf(
            "%s: no codec result seen for sector %0d with %0d errors", c.str(), b, c.inj_err[b]));
    end
  endfunction

  // Copyback: after an OK completion the destination page on the die as after any program
  // (data equal to the source's corrected data, address tag, CRC and the parity of the
  // destination t, descrambled with the destination's seed); after one that ended without
  // its program the destination's planes are still erased. No AXI data transfer: its
  // descriptor carries no scatter list, so add_cmd() maps no buffer line to it and any data
  // read or write it caused is an access outside rings and buffers.
  function void check_cb(idn_cmd c, idn_status_e st);
    n_cb++;
    if (st == IDN_ST_OK && c.exp_status == IDN_ST_OK && c.cb_prog != null) begin
      refm.check_flash(c.cb_prog);
      n_cb_flash++;
    end
    if (c.cb_no_prog && st == c.exp_status) begin
      for (int p = 0; p < 2; p++)
      if (c.plane_mask[p] && !refm.die[c.dst_die].page_erased(c.dst_block, p, c.dst_page))
        err($sformatf(
            "%s: %s without a program, but plane %0d of the destination is programmed",
            c.str(),
            st.name(),
            p
            ));
    end
  endfunction

  // A parity program of a poisoned context issues no NAND operation: its pages stay erased.
  function void check_no_program(idn_cmd c);
    for (int p = 0; p < 2; p++)
    if (c.plane_mask[p] && !refm.die[c.die].page_erased(c.block, p, c.page))
      err($sformatf("%s: XOR_POISONED, but plane %0d of the page was programmed", c.str(), p));
  endfunction

  function void check_buf(idn_cmd c);
    int unsigned bad = 0;
    int first = -1;
    foreach (c.exp_buf[i]) begin
      byte unsigned g;
      if (!c.exp_chk[i]) continue;
      g = mem.rd8(c.host_addr(i));
      n_checked_bytes++;
      if (g != c.exp_buf[i]) begin
        if (first < 0) first = i;
        bad++;
      end
    end
    if (bad != 0)
      err($sformatf(
          "%s: %0d host buffer bytes wrong; first at offset %0d (sector %0d): %02h, %02h expected",
          c.str(),
          bad,
          first,
          first / c.stride(),
          mem.rd8(
              c.host_addr(first)
          ),
          c.exp_buf[first]
          ));
  endfunction

  // The completion interrupt never rises more often than flagged completions were answered.
  task irq_mon();
    bit prev = 0;
    forever begin
      @(negedge evif.clk_host);
      if (!evif.rst_host_n) begin
        prev = 0;
        continue;
      end
      if (evif.irq_cpl && !prev) begin
        irq_rises++;
        if (irq_rises > irq_b_count)
          err($sformatf(
              "completion interrupt rise %0d with %0d flagged completions answered",
              irq_rises,
              irq_b_count
              ));
      end
      prev = evif.irq_cpl;
    end
  endtask
endclass
