// tb_fe_pkg: types, reference rules and classes of the front-end testbench.
// Function: declares the configuration-dependent structs for IDN_CFG, the reference model
//   of the specification's descriptor rules (validity, the command a valid descriptor
//   becomes, its completion class), written independently of the RTL, and includes one
//   class per file.
// Latency, handshakes: none.
`include "idn_typedefs.svh"
package tb_fe_pkg;
  import idn_pkg::*;
  localparam idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

  localparam int unsigned NSQ = CFG.NUM_SQ;
  localparam int unsigned NDIES = idn_num_dies(CFG);
  localparam int unsigned SPP = idn_spp(CFG);
  localparam int unsigned BPB = CFG.AXI_DW / 8;
  localparam int unsigned PAGE_BITS = 8;  // ADDR_FMT.PB programmed by the test
  localparam int unsigned XCTX = idn_xor_ctxs(CFG);  // XOR contexts of the configuration
  localparam int unsigned XN = (XCTX > 0) ? XCTX : 1;

  string test_name = "fe";

  function automatic void tb_fail(string why);
    $display("IDN-TEST FAIL %s %s (time %0t)", test_name, why, $time);
    $fatal(1, "front-end test failed");
  endfunction

  // Bytes of one raw sector area at t, rounded up to 64 bytes (the raw sector stride).
  function automatic int unsigned raw_stride(int unsigned t);
    int unsigned a;
    a = CFG.SECTOR_BYTES + 8 + (CFG.GF_M * t + 7) / 8;
    return (a + 63) / 64 * 64;
  endfunction

  function automatic bit is_data_op(int unsigned opc);
    return (opc == 1) || (opc == 2) || (opc == 9) || (opc == 10);
  endfunction

  // XOR control byte (descriptor byte 15) of the interface chapter: [1:0] ctx, [3:2] xop,
  // [6:4] reserved, [7] clear.
  function automatic int unsigned x_ctx(idn_desc_t d);
    return d.hdr.feat_addr[1:0];
  endfunction
  function automatic int unsigned x_op(idn_desc_t d);
    return d.hdr.feat_addr[3:2];
  endfunction
  function automatic bit x_clear(idn_desc_t d);
    return d.hdr.feat_addr[7];
  endfunction
  // An accumulate: a read with xop 1 or 2, a program with xop 1.
  function automatic bit is_xacc(idn_desc_t d);
    return (d.hdr.opcode == 1 && x_op(d) inside {1, 2}) || (d.hdr.opcode == 2 && x_op(d) == 1);
  endfunction
  // Waits for the context's count: a parity program or an XOR read-out.
  function automatic bit is_xwait(idn_desc_t d);
    return (d.hdr.opcode == 11) || (d.hdr.opcode == 2 && x_op(d) == 2);
  endfunction
  // Accumulate-only read or parity program: no scatter list.
  function automatic bit is_xonly(idn_desc_t d);
    return (d.hdr.opcode inside {1, 2}) && x_op(d) == 2;
  endfunction

  localparam int unsigned CB_RULES = 20;  // invalid rules of opcode 12 the generator makes

  // Copyback destination (idn_cb_dst_t, descriptor bytes 16..23) and the byte i of a
  // descriptor (interface chapter, Descriptor).
  function automatic idn_cb_dst_t cb_dst(idn_desc_t d);
    return d[191:128];
  endfunction
  function automatic logic [7:0] desc_byte(idn_desc_t d, int unsigned i);
    return d[8*i+:8];
  endfunction

  // Scatter list length in bytes: segments in order up to the first zero length.
  function automatic int unsigned sgl_bytes(idn_desc_t d, output bit len_bad);
    int unsigned n;
    n = 0;
    len_bad = 0;
    for (int j = 0; j < IDN_SEGS; j++) begin
      if (d.seg[j].len == 0) break;
      if (d.seg[j].len > 64) len_bad = 1;
      n += 64 * d.seg[j].len;
    end
    return n;
  endfunction

  // The descriptor rules of the specification. A raw read or program needs t in range
  // and a sector mask as well: its sector stride depends on t.
  function automatic bit ref_invalid(idn_desc_t d, int unsigned page_bits);
    idn_desc_hdr_t        h;
    int unsigned          opc;
    int unsigned          nsec;
    int unsigned          need;
    bit                   len_bad;
    logic          [31:0] allowed;
    h   = d.hdr;
    opc = h.opcode;
    if (opc < 1 || opc > 12) return 1;
    if (h.tag >= CFG.NUM_TAGS) return 1;
    if (opc != 11 && h.die >= NDIES) return 1;  // a read-out has no die
    // XOR control byte: zero on every opcode but read, program, read-out (and the feature
    // and read ID opcodes, whose byte 15 is an address)
    if (opc inside {1, 2, 11}) begin
      if (h.feat_addr[6:4] != 0 || x_op(d) == 3) return 1;
      if ((h.feat_addr != 0 || opc == 11) && x_ctx(d) >= XCTX) return 1;
      if (x_clear(d) && (x_op(d) == 0 || (opc == 2 && x_op(d) == 2))) return 1;
      if (opc == 11 && (x_op(d) != 0 || x_clear(d))) return 1;
    end else if (!(opc inside {5, 7, 8}) && h.feat_addr != 0) begin
      return 1;
    end
    if (opc == 11) begin
      // Plane and sector masks as for a read; the scatter list for its sectors
      if (h.plane_mask[1:0] == 0 || (CFG.PLANES < 2 && h.plane_mask[1])) return 1;
      allowed = 0;
      for (int p = 0; p < CFG.PLANES; p++) begin
        if (h.plane_mask[p]) allowed |= ((32'd1 << SPP) - 1) << (16 * p);
      end
      if (h.sect_mask == 0 || (h.sect_mask & ~allowed) != 0) return 1;
      need = $countones(h.sect_mask) * CFG.SECTOR_BYTES;
      if (sgl_bytes(d, len_bad) < need || len_bad) return 1;
    end
    if (h.flags[3:1] != 0 || h.plane_mask[7:2] != 0 || h.retry_ctl[6:4] != 0 ||
        h.retry_first[7:4] != 0) begin
      return 1;
    end
    if (opc == 12) begin
      // Copyback (interface chapter, Descriptor; copyback chapter, Front end): the source as
      // for a read, no scatter list check, the destination in bytes 16..23, bytes 24..63 zero.
      idn_cb_dst_t x;
      x = cb_dst(d);
      if (h.plane_mask[1:0] == 0 || (CFG.PLANES < 2 && h.plane_mask[1])) return 1;
      if (h.t < CFG.T_MIN || h.t > CFG.T_MAX) return 1;
      allowed = 0;
      for (int p = 0; p < CFG.PLANES; p++) begin
        if (h.plane_mask[p]) allowed |= ((32'd1 << SPP) - 1) << (16 * p);
      end
      if (h.sect_mask == 0 || (h.sect_mask & ~allowed) != 0) return 1;
      if ((h.page >> page_bits) != 0) return 1;
      if (x.die >= NDIES) return 1;
      if (x.t < CFG.T_MIN || x.t > CFG.T_MAX) return 1;
      if ((x.page >> page_bits) != 0) return 1;
      if (x.rsvd17 != 0 || x.rsvd23 != 0) return 1;
      if (d[511:192] != 0) return 1;
      // A copyback onto its own source page (same die, block and page).
      if (x.die == h.die && x.block == h.block && x.page == h.page) return 1;
      return 0;
    end
    if (is_data_op(opc) || opc == 3) begin
      if (h.plane_mask[1:0] == 0) return 1;
      if (CFG.PLANES < 2 && h.plane_mask[1]) return 1;
    end
    if (is_data_op(opc)) begin
      if (h.t < CFG.T_MIN || h.t > CFG.T_MAX) return 1;
      allowed = 0;
      for (int p = 0; p < CFG.PLANES; p++) begin
        if (h.plane_mask[p]) allowed |= ((32'd1 << SPP) - 1) << (16 * p);
      end
      if (h.sect_mask == 0 || (h.sect_mask & ~allowed) != 0) return 1;
      if ((h.page >> page_bits) != 0) return 1;
      nsec = $countones(h.sect_mask);
      need = nsec * ((opc == 9 || opc == 10) ? raw_stride(h.t) : CFG.SECTOR_BYTES);
      if (!is_xonly(d) && (sgl_bytes(d, len_bad) < need || len_bad)) return 1;
    end
    return 0;
  endfunction

  function automatic idn_cmd_t ref_cmd(idn_desc_t d);
    idn_cmd_t c;
    c = '0;
    case (d.hdr.opcode)
      1: c.kind = IDN_NOP_READ;
      2: c.kind = IDN_NOP_PROGRAM;
      3: c.kind = IDN_NOP_ERASE;
      4: c.kind = IDN_NOP_RESET;
      5: c.kind = IDN_NOP_READ_ID;
      6: c.kind = IDN_NOP_READ_STATUS;
      7: c.kind = IDN_NOP_SET_FEAT;
      8: c.kind = IDN_NOP_GET_FEAT;
      9: c.kind = IDN_NOP_READ;
      10: c.kind = IDN_NOP_PROGRAM;
      12: c.kind = IDN_NOP_COPYBACK;
      default: c.kind = IDN_NOP_RESET;
    endcase
    c.tag            = d.hdr.tag;
    c.raw            = (d.hdr.opcode == 9) || (d.hdr.opcode == 10);
    c.die            = d.hdr.die[IDN_DIE_W-1:0];
    c.plane_mask     = d.hdr.plane_mask[1:0];
    c.block          = d.hdr.block;
    c.page           = d.hdr.page;
    c.sect_mask      = d.hdr.sect_mask;
    c.t              = d.hdr.t[IDN_T_W-1:0];
    c.retry.en       = d.hdr.retry_ctl[7];
    c.retry.attempts = d.hdr.retry_ctl[3:0];
    c.retry.first    = d.hdr.retry_first[3:0];
    c.feat_addr      = d.hdr.feat_addr;
    c.feat_data      = d.hdr.sect_mask;
    // Copyback: the destination of bytes 16..23 (zero for the other kinds).
    if (d.hdr.opcode == 12) begin
      idn_cb_dst_t x;
      x           = cb_dst(d);
      c.dst_die   = x.die[IDN_DIE_W-1:0];
      c.dst_block = x.block;
      c.dst_page  = x.page;
      c.dst_t     = x.t[IDN_T_W-1:0];
    end
    return c;
  endfunction

  // Completion class: 0 read, 1 program, 2 erase, 3 other (raw reads and programs count
  // as reads and programs; a copyback counts as a program: copyback chapter, Front end,
  // Tag table, and the register chapter's CMD_COUNT).
  function automatic int unsigned ref_cls(int unsigned opc);
    case (opc)
      1, 9, 11: return 0;
      2, 10, 12: return 1;
      3: return 2;
      default: return 3;
    endcase
  endfunction

  `include "tb_fe_host.svh"
  `include "tb_fe_fw.svh"
  `include "tb_fe_sched.svh"
endpackage
