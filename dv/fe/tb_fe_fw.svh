// tb_fe_fw: firmware model: submission rings, descriptors and completion rings.
// Function: builds valid and invalid descriptors (the reference rules decide which is
//   which), writes them into host memory at the ring tail and rings the tail doorbell
//   without overfilling the ring; keeps a record per tag (descriptor, ring, index,
//   expected outcome). Reads each completion ring in order by its phase bit, checks every
//   entry against the record and the completion the scheduler stub requested (or INVALID
//   with all other fields zero), frees the tag and rings the head doorbell; a ring can be
//   paused to fill it. Expected error events are queued and matched.
// Latency, handshakes: register inputs driven after each rising edge.
class tb_fe_fw;
  typedef struct {
    idn_desc_t   d;
    int unsigned ring;
    int unsigned idx;
    bit          invalid;
    bit          dup;         // tag busy duplicate: consumed without completion
    bit          dispatched;
    int unsigned seq;         // posting order
    bit          xdone;       // accumulate: finished (last word or cancel)
    bit          xread;       // parity program or read-out: read its context
  } rec_t;

  virtual tb_fe_if vif;
  tb_fe_host host;
  int unsigned sq_log[NSQ];
  int unsigned cq_log[NSQ];
  int unsigned weight[NSQ];
  int unsigned tail[NSQ];
  int unsigned cq_head[NSQ];
  bit cq_phase[NSQ];
  bit cq_pause[NSQ];
  int unsigned cq_lag = 0;  // random delay before an entry is read
  rec_t rec[int unsigned];  // by tag value (0..255)
  idn_cpl_req_t sent[int unsigned];  // completion requested by the scheduler stub
  int unsigned free_tags[$];
  int unsigned free_bad_tags[$];  // out-of-range tag values (boot)
  int unsigned n_posted;
  int unsigned n_cpl;
  int unsigned n_cpl_ring[NSQ];
  int unsigned n_inv;
  int unsigned n_busy_ev;
  int unsigned cpl_cnt[int unsigned];  // completions by {irq, cls, err}
  int unsigned invalid_pct = 25;
  int unsigned xor_pct = 0;  // valid descriptors with XOR control (xor test)
  int unsigned cb_pct = 0;  // valid and invalid descriptors that are copybacks (cb test)
  int unsigned ring_quota = 256;  // tags one ring may hold
  int unsigned ring_tags[NSQ];
  bit restart_sq[NSQ];
  bit restart_cq[NSQ];

  function new(virtual tb_fe_if vif, tb_fe_host host);
    this.vif  = vif;
    this.host = host;
    for (int unsigned t = 0; t < CFG.NUM_TAGS; t++) free_tags.push_back(t);
    for (int unsigned t = CFG.NUM_TAGS; t < 256; t++) free_bad_tags.push_back(t);
    foreach (tail[r]) begin
      tail[r]     = 0;
      cq_head[r]  = 0;
      cq_phase[r] = 1;
      cq_pause[r] = 0;
      weight[r]   = 1;
    end
  endfunction

  // Ring geometry: SQ r at 1 MiB steps (ring 3 starts 128 bytes below a 4 KiB boundary),
  // CQ r likewise.
  function void setup(int unsigned sq_l[NSQ], int unsigned cq_l[NSQ], int unsigned w[NSQ]);
    for (int r = 0; r < NSQ; r++) begin
      sq_log[r]       = sq_l[r];
      cq_log[r]       = cq_l[r];
      weight[r]       = w[r];
      host.sq_base[r] = 64'h0001_0000_0000 + 64'h10_0000 * r + ((r == 3) ? 64'hF80 : 0);
      host.sq_n[r]    = 1 << sq_l[r];
      host.cq_base[r] = 64'h0002_0000_0000 + 64'h10_0000 * r + ((r == 2) ? 64'hFC0 : 0);
      host.cq_n[r]    = 1 << cq_l[r];
      host.cq_free[r] = new[host.cq_n[r]];
      foreach (host.cq_free[r][i]) host.cq_free[r][i] = 1;
    end
  endfunction

  function int unsigned sq_space(int unsigned r);
    int unsigned n;
    n = 1 << sq_log[r];
    return n - 1 - ((tail[r] - vif.ring_stat[r].sq_head) & (n - 1));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Descriptor generation
  // ---------------------------------------------------------------------------------------
  function automatic void fill_sgl(ref idn_desc_t d, input int unsigned need_units);
    int unsigned left;
    int unsigned j;
    d.seg = '0;
    left  = need_units;
    j     = 0;
    while (left > 0 && j < IDN_SEGS) begin
      int unsigned n;
      n = 1 + $urandom_range(((left < 64) ? left : 64) - 1);
      // The remaining segments must still be able to cover the rest.
      if (left - n > 64 * (IDN_SEGS - 1 - j)) n = left - 64 * (IDN_SEGS - 1 - j);
      d.seg[j].len  = 7'(n);
      d.seg[j].addr = IDN_SEG_ADDR_W'($urandom_range(32'h0FFF_FFFF) + 64'h0400_0000);
      left -= n;
      j++;
    end
    // Sometimes a longer list than needed.
    if (j < IDN_SEGS && $urandom_range(3) == 0) begin
      d.seg[j].len  = 7'(1 + $urandom_range(63));
      d.seg[j].addr = IDN_SEG_ADDR_W'($urandom());
    end
  endfunction

  // A valid copyback (opcode 12) from die src to die dst (< 0: random); the destination in
  // bytes 16..23, bytes 24..63 zero.
  function automatic idn_desc_t gen_cb(int unsigned tag, int src = -1, int dst = -1);
    idn_desc_t d;
    idn_cb_dst_t x;
    logic [31:0] allowed;
    d                 = '0;
    d.hdr.opcode      = 4'd12;
    d.hdr.flags       = 4'($urandom_range(1));
    d.hdr.tag         = 8'(tag);
    d.hdr.die         = 8'((src >= 0) ? src : $urandom_range(NDIES - 1));
    d.hdr.plane_mask  = 8'(1 + $urandom_range((CFG.PLANES > 1) ? 2 : 0));
    d.hdr.block       = 16'($urandom());
    d.hdr.page        = 16'($urandom_range((1 << PAGE_BITS) - 1));
    d.hdr.t           = 8'(CFG.T_MIN + $urandom_range(CFG.T_MAX - CFG.T_MIN));
    d.hdr.retry_ctl   = {1'($urandom_range(1)), 3'b000, 4'($urandom())};
    d.hdr.retry_first = {4'b0000, 4'($urandom())};
    allowed           = 0;
    for (int p = 0; p < 2; p++) if (d.hdr.plane_mask[p]) allowed |= ((1 << SPP) - 1) << (16 * p);
    d.hdr.sect_mask = $urandom() & allowed;
    if (d.hdr.sect_mask == 0) d.hdr.sect_mask = allowed & ~(allowed - 1);
    x       = '0;
    x.die   = 8'((dst >= 0) ? dst : $urandom_range(NDIES - 1));
    x.block = IDN_BLOCK_W'($urandom());
    x.page  = IDN_PAGE_W'($urandom_range((1 << PAGE_BITS) - 1));
    x.t     = 8'(CFG.T_MIN + $urandom_range(CFG.T_MAX - CFG.T_MIN));
    // Not onto its own source page (invalid: rule 19 below).
    if (x.die == d.hdr.die && x.block == d.hdr.block && x.page == d.hdr.page) x.block += 1;
    d[191:128] = x;
    return d;
  endfunction

  // A copyback with the invalid rule k of the interface chapter made wrong (0..19; 19: the
  // destination is the source page); the reference rules confirm it.
  function automatic idn_desc_t gen_cb_invalid(int unsigned tag, int unsigned k);
    idn_desc_t   d;
    idn_cb_dst_t x;
    int unsigned n;
    n = 0;
    do begin
      d = gen_cb(tag);
      x = cb_dst(d);
      case (k)
        0:  d.hdr.die = 8'(NDIES + $urandom_range(255 - NDIES));
        1:  d.hdr.flags[1+$urandom_range(2)] = 1'b1;
        2:  d.hdr.plane_mask[2+$urandom_range(5)] = 1'b1;
        3:  d.hdr.retry_ctl[4+$urandom_range(2)] = 1'b1;
        4:  d.hdr.retry_first[4+$urandom_range(3)] = 1'b1;
        5:  d.hdr.plane_mask[1:0] = 2'b00;
        6:  d.hdr.t = 8'(CFG.T_MIN - 1 - $urandom_range(CFG.T_MIN - 1));
        7:  d.hdr.t = 8'(CFG.T_MAX + 1 + $urandom_range(255 - CFG.T_MAX - 1));
        8:  d.hdr.sect_mask = 32'h0;
        9: begin
          // A sector of a plane the plane mask does not select
          d.hdr.plane_mask[1:0] = 2'(1 + $urandom_range(1));
          d.hdr.sect_mask = (d.hdr.plane_mask[0] ? 32'h1 : 32'h1_0000) |
              (d.hdr.plane_mask[0] ? (32'h1 << (16 + $urandom_range(SPP - 1))) :
              (32'h1 << $urandom_range(SPP - 1)));
        end
        10: begin
          // A sector index at or beyond the sectors per page (none when SPP is 16)
          if (SPP < 16) d.hdr.sect_mask |= 32'h1 << (SPP + $urandom_range(15 - SPP));
          else d.hdr.sect_mask = 32'h0;
        end
        11: d.hdr.page = 16'((1 << PAGE_BITS) + $urandom_range(16'hFFFF - (1 << PAGE_BITS)));
        12: d.hdr.feat_addr = 8'(1 + $urandom_range(254));
        13: x.die = 8'(NDIES + $urandom_range(255 - NDIES));
        14: begin
          if ($urandom_range(1) == 0) x.t = 8'($urandom_range(CFG.T_MIN - 1));
          else x.t = 8'(CFG.T_MAX + 1 + $urandom_range(255 - CFG.T_MAX - 1));
        end
        15: x.page = IDN_PAGE_W'((1 << PAGE_BITS) + $urandom_range(16'hFFFF - (1 << PAGE_BITS)));
        16: x.rsvd17 = 8'(1 + $urandom_range(254));
        17: x.rsvd23 = 8'(1 + $urandom_range(254));
        19: begin
          // Onto its own source page: same die, block and page (two planes or one)
          x.die   = d.hdr.die;
          x.block = d.hdr.block;
          x.page  = d.hdr.page;
        end
        default: begin
          // One byte of 24..63 not zero
          int unsigned b;
          b = 24 + $urandom_range(39);
          d[8*b+:8] = 8'(1 + $urandom_range(254));
        end
      endcase
      if ((k >= 13 && k <= 17) || k == 19) d[191:128] = x;
      n++;
      if (n > 100) tb_fail($sformatf("generator: copyback rule %0d never invalid", k));
    end while (!ref_invalid(
        d, PAGE_BITS
    ));
    return d;
  endfunction

  function automatic idn_desc_t gen_valid(int unsigned tag, int die = -1);
    idn_desc_t d;
    int unsigned opc;
    int unsigned pick;
    logic [31:0] allowed;
    if (cb_pct > 0 && $urandom_range(99) < cb_pct) return gen_cb(tag, die);
    d = '0;
    pick = $urandom_range(99);
    opc  = (pick < 35) ? 1 : (pick < 60) ? 2 : (pick < 70) ? 3 : (pick < 76) ? 9 :
        (pick < 82) ? 10 : 4 + $urandom_range(4);
    d.hdr.opcode = 4'(opc);
    d.hdr.flags = 4'($urandom_range(1));
    d.hdr.tag = 8'(tag);
    d.hdr.die = 8'((die >= 0) ? die : $urandom_range(NDIES - 1));
    d.hdr.plane_mask = 8'(1 + $urandom_range(2));
    d.hdr.block = 16'($urandom());
    d.hdr.page = 16'($urandom_range((1 << PAGE_BITS) - 1));
    d.hdr.t = 8'(CFG.T_MIN + $urandom_range(CFG.T_MAX - CFG.T_MIN));
    d.hdr.retry_ctl = {1'($urandom_range(1)), 3'b000, 4'($urandom())};
    d.hdr.retry_first = {4'b0000, 4'($urandom())};
    d.hdr.feat_addr = 8'($urandom());
    // Byte 15 is an address only for read ID and set and get features; zero otherwise.
    if (!(opc inside {5, 7, 8})) d.hdr.feat_addr = 8'h00;
    if (xor_pct > 0 && XCTX > 0 && $urandom_range(99) < xor_pct) begin
      int unsigned k;
      k = $urandom_range(4);
      opc = (k < 2) ? 1 : (k < 4) ? 2 : 11;
      d.hdr.opcode = 4'(opc);
      d.hdr.feat_addr = 8'h00;
      d.hdr.feat_addr[1:0] = 2'($urandom_range(XCTX - 1));
      d.hdr.feat_addr[3:2] = (k == 0 || k == 2) ? 2'd1 : (k == 4) ? 2'd0 : 2'd2;
      // clear with an accumulate (not a parity program), a fifth of the time
      d.hdr.feat_addr[7] = (k < 3) && ($urandom_range(4) == 0);
    end
    allowed = 0;
    for (int p = 0; p < 2; p++) if (d.hdr.plane_mask[p]) allowed |= ((1 << SPP) - 1) << (16 * p);
    d.hdr.sect_mask = $urandom() & allowed;
    if (d.hdr.sect_mask == 0) d.hdr.sect_mask = allowed & ~(allowed - 1);
    if (is_data_op(opc) || opc == 11) begin
      int unsigned stride;
      stride = (opc == 9 || opc == 10) ? raw_stride(d.hdr.t) : CFG.SECTOR_BYTES;
      // Keep the need within eight full segments.
      while ($countones(
          d.hdr.sect_mask
      ) * stride > IDN_SEGS * 64 * 64) begin
        d.hdr.sect_mask &= d.hdr.sect_mask - 1;
      end
      // Accumulate-only reads and parity programs have no list (a short one is ignored).
      if (is_xonly(d)) fill_sgl(d, $urandom_range(2));
      else fill_sgl(d, $countones(d.hdr.sect_mask) * stride / 64);
    end else begin
      fill_sgl(d, $urandom_range(3));
      if (opc != 7) d.hdr.sect_mask = $urandom();  // ignored outside data commands
    end
    return d;
  endfunction

  function automatic logic [3:0] undef_opc(int unsigned r);
    case (r)
      0: return 4'd11;
      2: return 4'd14;
      3: return 4'd15;
      default: return 4'd13;
    endcase
  endfunction

  // One field made wrong (the reference rules confirm the result is invalid).
  function automatic idn_desc_t gen_invalid(int unsigned tag);
    idn_desc_t   d;
    int unsigned k;
    if (cb_pct > 0 && $urandom_range(99) < cb_pct)
      return gen_cb_invalid(tag, $urandom_range(CB_RULES - 1));
    do begin
      d = gen_valid(tag);
      k = $urandom_range((xor_pct > 0) ? 13 : 10);
      case (k)
        // An undefined opcode: 0 or 13..15 (11 is the XOR read-out, invalid with the fields
        // of another opcode; 12, the copyback, has its own rules above), as many draws as
        // before.
        0: d.hdr.opcode = ($urandom_range(1) == 0) ? 4'd0 : undef_opc($urandom_range(4));
        1: d.hdr.die = 8'(NDIES + $urandom_range(255 - NDIES));
        2: d.hdr.flags[1+$urandom_range(2)] = 1'b1;
        3: d.hdr.plane_mask[2+$urandom_range(5)] = 1'b1;
        4: d.hdr.retry_ctl[4+$urandom_range(2)] = 1'b1;
        5: d.hdr.plane_mask[1:0] = 2'b00;
        6:
        d.hdr.t = ($urandom_range(1) == 0) ? 8'(CFG.T_MIN - 1) :
            8'(CFG.T_MAX + 1 + $urandom_range(40));
        7:
        d.hdr.sect_mask = ($urandom_range(1) == 0) ?
            32'h0 : (d.hdr.sect_mask | (32'h1 << (d.hdr.plane_mask[0] ? 16 : 0) << SPP) |
                     (d.hdr.plane_mask[1] ? 32'h0 : 32'h1_0000));
        8: d.hdr.page = 16'((1 << PAGE_BITS) + $urandom_range(100));
        9: begin
          // Scatter list one unit short, or a segment longer than 64 units.
          if ($urandom_range(1) == 0) begin
            for (int j = IDN_SEGS - 1; j >= 0; j--) begin
              if (d.seg[j].len != 0) begin
                d.seg[j].len = d.seg[j].len - 7'd1;
                break;
              end
            end
          end else begin
            d.seg[0].len = 7'(65 + $urandom_range(62));
          end
        end
        11: begin
          // XOR byte of a read or program: a reserved bit, xop 3, a context the
          // configuration does not have, clear without an accumulate or on a parity program
          d.hdr.opcode = 4'(1 + $urandom_range(1));
          case ($urandom_range(
              3
          ))
            0: d.hdr.feat_addr = 8'(1 << (4 + $urandom_range(2))) | 8'h04;
            1: d.hdr.feat_addr = 8'h0C;
            2: d.hdr.feat_addr = (XCTX < 4) ? 8'(32'h04 | XCTX) : 8'h80;
            default: d.hdr.feat_addr = 8'h88;
          endcase
        end
        12: begin
          // XOR read-out with xop or clear, or an XOR byte on an opcode without one
          if ($urandom_range(1) == 0) begin
            d.hdr.opcode = 4'd11;
            d.hdr.feat_addr = ($urandom_range(1) == 0) ? 8'h04 : 8'h80;
          end else begin
            d.hdr.opcode = 4'(($urandom_range(1) == 0) ? 3 : 9);
            d.hdr.feat_addr = 8'h04;
          end
        end
        13: begin
          // XOR read-out with no sector
          d.hdr.opcode = 4'd11;
          d.hdr.feat_addr = 8'h00;
          d.hdr.sect_mask = 32'h0;
        end
        default: d.hdr.retry_first[4+$urandom_range(3)] = 1'b1;
      endcase
    end while (!ref_invalid(
        d, PAGE_BITS
    ));
    return d;
  endfunction

  function bit tag_avail();
    return free_tags.size() > 0;
  endfunction

  function int unsigned take_tag();
    int unsigned i;
    i = $urandom_range(free_tags.size() - 1);
    take_tag = free_tags[i];
    free_tags.delete(i);
  endfunction

  // Write a descriptor at the ring tail (the doorbell follows in the next drive).
  function void post(int unsigned r, idn_desc_t d, bit dup = 0);
    longint unsigned a;
    rec_t            e;
    a = host.sq_base[r] + 64 * tail[r];
    for (int i = 0; i < 64; i++) host.mem[a+i] = d[8*i+:8];
    if (!dup) begin
      e.d          = d;
      e.ring       = r;
      e.idx        = tail[r];
      e.invalid    = ref_invalid(d, PAGE_BITS);
      e.dup        = 0;
      e.dispatched = 0;
      e.seq        = n_posted;
      e.xdone      = 0;
      e.xread      = 0;
      if (rec.exists(d.hdr.tag)) tb_fail($sformatf("tag %0d posted twice", d.hdr.tag));
      rec[d.hdr.tag] = e;
      if (e.invalid) n_inv++;
    end else begin
      idn_err_ev_t ev;
      ev      = '0;
      ev.code = IDN_ERR_TAG_BUSY;
      ev.tag  = d.hdr.tag;
      ev.ring = 2'(r);
      ev.ridx = 16'(tail[r]);
      host.exp_err.push_back(ev);
    end
    tail[r] = (tail[r] + 1) & ((1 << sq_log[r]) - 1);
    n_posted++;
  endfunction

  // Post one random descriptor (valid or invalid) on ring r if there is room and a tag.
  function bit post_random(int unsigned r, int die = -1);
    idn_desc_t d;
    if (sq_space(r) == 0 || ring_tags[r] >= ring_quota) return 0;
    if ($urandom_range(99) < invalid_pct && die < 0) begin
      if (CFG.NUM_TAGS < 256 && $urandom_range(3) == 0 && free_bad_tags.size() > 0) begin
        d = gen_invalid(free_bad_tags.pop_front());
      end else begin
        if (!tag_avail()) return 0;
        d = gen_invalid(take_tag());
      end
    end else begin
      if (!tag_avail()) return 0;
      d = gen_valid(take_tag(), die);
      if (ref_invalid(d, PAGE_BITS)) begin
        tb_fail($sformatf("generator: valid descriptor judged invalid: %h", d));
      end
    end
    post(r, d);
    ring_tags[r]++;
    return 1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Completion rings
  // ---------------------------------------------------------------------------------------
  function void check_cpl(int unsigned r, idn_cpl_t c);
    rec_t        e;
    int unsigned tag;
    int unsigned key;
    tag = c.tag;
    if (!rec.exists(tag)) tb_fail($sformatf("CQ %0d: completion for unknown tag %0d", r, tag));
    e = rec[tag];
    if (e.ring != r)
      tb_fail($sformatf("tag %0d completed on CQ %0d, fetched from SQ %0d", tag, r, e.ring));
    if (c.sq != r || c.rsvd != 0) tb_fail($sformatf("tag %0d: sq %0d rsvd %0d", tag, c.sq, c.rsvd));
    if (e.invalid) begin
      if (c.status != IDN_ST_INVALID || c.result != 0 || c.erased_mask != 0 ||
          c.tot_cbits != 0 || c.max_cbits != 0 || c.retries != 0) begin
        tb_fail($sformatf("tag %0d: INVALID completion expected, status %0d", tag, c.status));
      end
      if (e.dispatched) tb_fail($sformatf("invalid tag %0d reached the scheduler", tag));
    end else begin
      idn_cpl_req_t s;
      if (!sent.exists(tag)) tb_fail($sformatf("tag %0d completed without a request", tag));
      s = sent[tag];
      if (c.status != s.status || c.result != s.result || c.erased_mask != s.erased_mask ||
          c.tot_cbits != s.tot_cbits || c.max_cbits != s.max_cbits || c.retries != s.retries) begin
        tb_fail($sformatf("tag %0d: completion fields differ from the request", tag));
      end
      sent.delete(tag);
    end
    key = {e.d.hdr.flags[0], 2'(ref_cls(e.d.hdr.opcode)), (c.status != 0)};
    cpl_cnt[key] = cpl_cnt.exists(key) ? cpl_cnt[key] + 1 : 1;
    rec.delete(tag);
    if (tag < CFG.NUM_TAGS) free_tags.push_back(tag);
    else free_bad_tags.push_back(tag);
    if (ring_tags[r] > 0) ring_tags[r]--;
    n_cpl++;
    n_cpl_ring[r]++;
  endfunction

  function void poll_cq(int unsigned r);
    longint unsigned a;
    idn_cpl_t        c;
    int unsigned     n;
    n = 1 << cq_log[r];
    a = host.cq_base[r] + 16 * cq_head[r];
    for (int i = 0; i < 16; i++) c[8*i+:8] = host.mem.exists(a + i) ? host.mem[a+i] : 8'h00;
    if (c.phase != cq_phase[r]) return;
    check_cpl(r, c);
    host.cq_free[r][cq_head[r]] = 1;
    cq_head[r] = (cq_head[r] + 1) % n;
    if (cq_head[r] == 0) cq_phase[r] = !cq_phase[r];
  endfunction

  // Error events: tag busy events match the queue built at posting; fetch and completion
  // write errors match what the host model injected.
  function void check_err(idn_err_ev_t ev);
    int k;
    k = -1;
    foreach (host.exp_err[i]) begin
      if (host.exp_err[i].code == ev.code && host.exp_err[i].ring == ev.ring &&
          host.exp_err[i].ridx == ev.ridx &&
          (ev.code != IDN_ERR_TAG_BUSY || host.exp_err[i].tag == ev.tag)) begin
        k = i;
        break;
      end
    end
    if (k < 0) begin
      tb_fail($sformatf(
              "unexpected error event code %0d ring %0d idx %0d tag %0d",
              ev.code,
              ev.ring,
              ev.ridx,
              ev.tag
              ));
    end
    if (ev.code == IDN_ERR_TAG_BUSY) n_busy_ev++;
    host.exp_err.delete(k);
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n) begin
        if (vif.err_ev_valid) check_err(vif.err_ev);
        for (int r = 0; r < NSQ; r++) begin
          if (!cq_pause[r] && (cq_lag == 0 || $urandom_range(cq_lag) == 0)) poll_cq(r);
        end
      end
      // The doorbell registers are driven in reset too (the register file resets them).
      for (int r = 0; r < NSQ; r++) begin
        vif.ring_regs[r].sq_tail    <= 16'(tail[r]);
        vif.ring_regs[r].cq_head    <= 16'(cq_head[r]);
        vif.ring_regs[r].sq_restart <= restart_sq[r];
        vif.ring_regs[r].cq_restart <= restart_cq[r];
        restart_sq[r] = 0;
        restart_cq[r] = 0;
      end
    end
  endtask

  // After a reset of the block: every ring starts empty at entry 0 with phase 1, the
  // completion rings are cleared, every tag is free and nothing is expected.
  function void restart_all();
    rec.delete();
    sent.delete();
    free_tags.delete();
    free_bad_tags.delete();
    for (int unsigned t = 0; t < CFG.NUM_TAGS; t++) free_tags.push_back(t);
    for (int unsigned t = CFG.NUM_TAGS; t < 256; t++) free_bad_tags.push_back(t);
    host.exp_err.delete();
    cpl_cnt.delete();
    n_cpl = 0;
    for (int r = 0; r < NSQ; r++) begin
      tail[r]       = 0;
      cq_head[r]    = 0;
      cq_phase[r]   = 1;
      ring_tags[r]  = 0;
      n_cpl_ring[r] = 0;
      for (int i = 0; i < host.cq_n[r]; i++) begin
        host.cq_free[r][i] = 1;
        for (int b = 0; b < 16; b++) host.mem[host.cq_base[r]+16*i+b] = 8'h00;
      end
    end
  endfunction

  // Register values at the start of a test.
  function void program_regs();
    for (int r = 0; r < NSQ; r++) begin
      vif.ring_regs[r]           = '0;
      vif.ring_regs[r].sq_base   = host.sq_base[r];
      vif.ring_regs[r].sq_size   = 5'(sq_log[r]);
      vif.ring_regs[r].sq_weight = 8'(weight[r]);
      vif.ring_regs[r].cq_base   = host.cq_base[r];
      vif.ring_regs[r].cq_size   = 5'(cq_log[r]);
    end
  endfunction
endclass
