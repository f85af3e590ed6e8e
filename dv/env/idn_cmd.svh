// idn_cmd: one firmware command: the descriptor fields, its host buffer (scatter segments),
// the program data, the expected completion filled in by the reference model, and what
// the scoreboard observed. pack() builds the 64 descriptor bytes bit-exactly from the
// descriptor table of the interface chapter (byte fields, little-endian), independently
// of the design's packed structs.
class idn_cmd;
  typedef struct {
    longint      addr;  // 64-byte aligned host address
    int unsigned len;   // 64-byte units, 1..64
  } seg_t;

  static int unsigned next_id = 0;
  int unsigned id;  // submission order over the whole test
  // Descriptor
  idn_opc_e opc;
  logic [3:0] flags = 4'(1 << IDN_FLAG_IRQ);
  int unsigned tag;
  int unsigned die;
  logic [7:0] plane_mask = 8'h00;
  int unsigned block;
  int unsigned page;
  logic [31:0] sect_mask = 32'h0;  // set features: P1..P4
  int unsigned t;
  logic [7:0] retry_ctl = 8'h00;
  logic [7:0] retry_first = 8'h00;
  logic [7:0] feat_addr = 8'h00;
  seg_t seg[$];
  bit bad_rsvd;  // test: set a reserved bit (invalid descriptor)
  // Copyback destination (idn_cb_dst_t, descriptor bytes 16..23); plane and sector masks
  // are the source's. cb_rsvd sets the reserved byte 17 (invalid descriptor).
  int unsigned dst_die;
  int unsigned dst_block;
  int unsigned dst_page;
  int unsigned dst_t;
  bit cb_rsvd;
  idn_cmd cb_prog;  // reference model: the copyback's destination program (flash check)
  bit cb_no_prog;  // reference model: the copyback ends without a program (page erased)
  // Placement
  int unsigned ring;
  int unsigned ring_idx;
  // Host buffer: the selected sectors, k-th at k*S (raw: stride rounded to 64 bytes)
  longint buf_addr[$];  // byte address of each buffer byte run, one per segment
  int unsigned buf_bytes;
  byte unsigned wdata[];  // program data (host buffer contents)
  byte unsigned fill = 8'hDB;  // read buffer pre-fill pattern
  // Expected completion (reference model)
  idn_status_e exp_status;
  logic [31:0] exp_result = 32'h0;
  logic [31:0] exp_erased = 32'h0;
  int unsigned exp_tot;
  int unsigned exp_max;
  int unsigned exp_retries;
  bit chk_result = 1;
  bit chk_cbits = 1;
  bit chk_retries = 1;
  bit chk_data = 1;
  bit any_status = 0;  // race (abort, reset): any of the listed statuses
  idn_status_e alt_status[$];
  // Expected host buffer contents of a read (per byte: value, and whether it is checked)
  byte unsigned exp_buf[];
  bit exp_chk[];
  // Observed
  longint submit_cyc;
  longint cpl_cyc;
  longint cpl_aw_cyc;  // host cycle of the completion's AW
  longint data_b_last;  // host cycle of the last data write response
  longint data_aw_after;  // data write AW after the completion AW (-1: none)
  int unsigned data_writes;
  bit done;
  byte unsigned cpl[16];
  // Error counts injected per sector (index 16p+i), for coverage
  int unsigned inj_err[32];
  // Reference decode of sectors with more than t errors (index 16p+i): the codec result the
  // reference decoder predicts for the first attempt (-1: not decoded), and whether the
  // sector must never get a clean or corrected result
  int exp_sres[32];
  bit never_good[32];

  function new();
    id = next_id++;
    foreach (inj_err[i]) inj_err[i] = 0;
    foreach (exp_sres[i]) exp_sres[i] = -1;
    foreach (never_good[i]) never_good[i] = 0;
    data_b_last   = -1;
    data_aw_after = -1;
  endfunction

  // An XOR read-out writes its sectors to host memory as a read does.
  function bit is_rd();
    return opc == IDN_OPC_READ || opc == IDN_OPC_RAW_READ || opc == IDN_OPC_XOR_READOUT;
  endfunction

  function bit is_pg();
    return opc == IDN_OPC_PROGRAM || opc == IDN_OPC_RAW_PROGRAM;
  endfunction

  function bit is_cb();
    return opc == IDN_OPC_COPYBACK;
  endfunction

  function bit is_raw();
    return opc == IDN_OPC_RAW_READ || opc == IDN_OPC_RAW_PROGRAM;
  endfunction

  // XOR control (descriptor byte 15 of a read, a program and an XOR read-out)
  function int unsigned xctx();
    return feat_addr[1:0];
  endfunction

  function int unsigned xop();
    return (opc inside {IDN_OPC_READ, IDN_OPC_PROGRAM}) ? int'(feat_addr[3:2]) : 0;
  endfunction

  function bit xclear();
    return feat_addr[7];
  endfunction

  // An accumulate-only read or a parity program: no host data, the scatter list ignored.
  function bit no_host();
    return xop() == IDN_XOP_ONLY;
  endfunction

  function int unsigned nsect();
    return $countones(sect_mask);
  endfunction

  // Bytes of host buffer per selected sector.
  function int unsigned stride();
    if (is_raw()) return (idn_area_bytes(CFG, t) + 63) / 64 * 64;
    return S;
  endfunction

  function int unsigned need_bytes();
    if (no_host()) return 0;
    if (is_rd() || is_pg()) return nsect() * stride();
    return 0;
  endfunction

  // Host byte address of buffer offset o (through the scatter list).
  function longint host_addr(int unsigned o);
    int unsigned base = 0;
    foreach (seg[j]) begin
      if (o < base + seg[j].len * 64) return seg[j].addr + (o - base);
      base += seg[j].len * 64;
    end
    return -1;
  endfunction

  function void pack(output byte unsigned d[64]);
    logic [47:0] s;
    foreach (d[i]) d[i] = 8'h00;
    d[0]  = {flags, 4'(opc)};
    d[1]  = 8'(tag);
    d[2]  = 8'(die);
    d[3]  = plane_mask;
    d[4]  = 8'(block);
    d[5]  = 8'(block >> 8);
    d[6]  = 8'(page);
    d[7]  = 8'(page >> 8);
    d[8]  = sect_mask[7:0];
    d[9]  = sect_mask[15:8];
    d[10] = sect_mask[23:16];
    d[11] = sect_mask[31:24];
    d[12] = 8'(t);
    d[13] = retry_ctl;
    d[14] = retry_first;
    d[15] = feat_addr;
    foreach (seg[j]) begin
      if (j >= IDN_SEGS || is_cb()) break;
      s = {41'(seg[j].addr >> 6), 7'(seg[j].len)};
      for (int b = 0; b < 6; b++) d[16+6*j+b] = s[8*b+:8];
    end
    if (is_cb()) begin
      d[16] = 8'(dst_die);
      d[17] = cb_rsvd ? 8'h01 : 8'h00;
      d[18] = 8'(dst_block);
      d[19] = 8'(dst_block >> 8);
      d[20] = 8'(dst_page);
      d[21] = 8'(dst_page >> 8);
      d[22] = 8'(dst_t);
      d[23] = 8'h00;
    end
    if (bad_rsvd) d[0][7] = 1'b1;  // flags bit 3: reserved
  endfunction

  function string str();
    if (is_cb())
      return $sformatf(
          "cmd#%0d COPYBACK tag %0d ring %0d die %0d pl %0b blk %0d pg %0d sm %08h t %0d %s",
          id,
          tag,
          ring,
          die,
          plane_mask[1:0],
          block,
          page,
          sect_mask,
          t,
          $sformatf(
              "-> die %0d blk %0d pg %0d t %0d", dst_die, dst_block, dst_page, dst_t
          )
      );
    return $sformatf(
        "cmd#%0d %s tag %0d ring %0d die %0d pl %0b blk %0d pg %0d sm %08h t %0d x %02h",
        id,
        opc.name(),
        tag,
        ring,
        die,
        plane_mask[1:0],
        block,
        page,
        sect_mask,
        t,
        feat_addr
    );
  endfunction
endclass
