// idn_fe_check: descriptor validation and command decode.
// Function: from one descriptor (registered by the caller) computes, in two register
//   stages, whether it is invalid under the descriptor rules of the specification (a tag
//   beyond NUM_TAGS is a field out of range and makes it invalid too), its
//   command (idn_cmd_t), completion class, interrupt flag and scatter list. Stage 1 checks
//   every field and counts the selected sectors and the scatter list length; stage 2
//   compares the list length with the bytes the selected sectors need (S per sector, or
//   the raw sector stride: A(t) rounded up to 64 bytes). XOR control (byte 15 of a read,
//   a program with ECC and an XOR read-out) is checked against the XCTX contexts of the
//   block and classified: an accumulate registers with the XOR engine at dispatch, a parity
//   program or XOR read-out waits for its context's count to reach zero. A copyback (opcode
//   12) is checked as a read without a scatter list plus its destination (idn_cb_dst_t in
//   bytes 16..23: die, t, page, reserved bytes 17 and 23) and bytes 24..63 zero, and a
//   destination equal to its source page (die, block, page) is invalid; its command carries
//   the destination in the dst_* fields (zero for every other kind).
// Latency: start_i to valid_o 2 cycles; the result holds until the next start_i.
// Handshakes: start_i is a pulse with desc_i stable in that cycle.
module idn_fe_check #(
    parameter idn_pkg::idn_cfg_t CFG  = idn_pkg::IDN_CFG_DATACENTER,
    parameter int unsigned       XCTX = idn_pkg::idn_xor_ctxs(CFG),
    // XOR operations the block's data paths serve: programs with XOR control (accumulate,
    // parity program) and XOR read-outs; without them those descriptors are invalid
    parameter bit                XPRG = 1'b1,
    parameter bit                XRO  = 1'b1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Descriptor and register fields
    input  logic                     start_i,
    input  idn_pkg::idn_desc_t       desc_i,
    input  logic               [3:0] page_bits_i,
    // Result
    output logic                     valid_o,
    output logic                     invalid_o,
    output idn_pkg::idn_cmd_t        cmd_o,
    output logic               [1:0] cls_o,
    output logic                     irq_o,
    output idn_pkg::idn_sgl_t        sgl_o,
    // XOR class of the command (with cmd_o)
    output logic                     xacc_o,       // registers an accumulate at dispatch
    output logic                     xwait_o,      // parity program or XOR read-out
    output logic                     xro_o,        // XOR read-out (opcode 11): no die command
    // Copyback (opcode 12, with cmd_o): source and destination are one die
    output logic                     cb_o,
    output logic                     cb_same_o
);

  import idn_pkg::*;

  localparam int unsigned SPP = idn_spp(CFG);
  localparam int unsigned NDIES = idn_num_dies(CFG);
  localparam int unsigned UNIT = IDN_SEG_UNIT;  // 64 bytes
  localparam int unsigned SEC_UNITS = CFG.SECTOR_BYTES / UNIT;  // data sector in 64 B units
  localparam int unsigned UNITS_W = $clog2(IDN_SEGS * 64 + 1);  // scatter list in 64 B units
  localparam int unsigned NSEC_W = $clog2(IDN_SMASK_W + 1);
  localparam int unsigned AREA_W = 16;
  localparam int unsigned SU_W = 8;  // sector stride in 64 B units
  localparam int unsigned NEED_W = NSEC_W + SU_W;
  localparam logic [6:0] SEG_LEN_MAX = 7'd64;
  // Copyback: the destination in bytes 16..23, bytes 24..63 reserved
  localparam int unsigned CB_DST_LSB = 128;
  localparam int unsigned CB_RSVD_LSB = CB_DST_LSB + $bits(idn_pkg::idn_cb_dst_t);
  localparam int unsigned CB_RSVD_W = 512 - CB_RSVD_LSB;

  // Completion classes
  localparam logic [1:0] CLS_READ = 2'd0;
  localparam logic [1:0] CLS_PROG = 2'd1;
  localparam logic [1:0] CLS_ERASE = 2'd2;
  localparam logic [1:0] CLS_OTHER = 2'd3;

  if (CFG.SECTOR_BYTES % UNIT != 0) begin : g_check_sector
    $fatal(1, "idn_fe_check: sector not a multiple of 64 B");
  end
  if (SPP > IDN_SPP_MAX) begin : g_check_spp
    $fatal(1, "idn_fe_check: too many sectors per page");
  end

  if (XCTX > idn_pkg::IDN_XCTX_MAX) begin : g_check_xctx
    $fatal(1, "idn_fe_check: more XOR contexts than the control byte names");
  end

  // Contexts the block has (none with XCTX = 0)
  localparam logic [IDN_XCTX_MAX-1:0] XCTX_MASK = IDN_XCTX_MAX'((1 << XCTX) - 1);

  idn_desc_hdr_t hdr;
  idn_xor_ctl_t  xctl;
  idn_cb_dst_t   dst;
  assign hdr  = desc_i.hdr;
  assign xctl = idn_xor_ctl_t'(hdr.feat_addr);
  assign dst  = idn_cb_dst_t'(desc_i[CB_RSVD_LSB-1:CB_DST_LSB]);

  // ---------------------------------------------------------------------------------------
  // Stage 1: field checks, sector count, scatter list length, sector stride
  // ---------------------------------------------------------------------------------------
  logic                       op_ok;
  logic                       is_data;  // read, program, raw read, raw program
  logic                       is_plane;  // data operations and erase
  logic                       is_raw;
  logic                       is_cb;  // copyback: a read's source checks, no scatter list
  logic                       cb_bad;  // its destination or reserved bytes
  logic                       cb_self;  // its destination is its source page
  logic                       bad1;
  logic     [IDN_SMASK_W-1:0] allowed;
  logic     [     NSEC_W-1:0] nsec;
  logic     [    UNITS_W-1:0] seg_units;
  logic                       seg_bad;
  logic     [     AREA_W-1:0] area;
  logic     [       SU_W-1:0] stride;
  idn_cmd_t                   cmd;
  logic     [            1:0] cls;
  logic                       is_ro;  // XOR read-out
  logic                       x_ok;  // the opcode takes an XOR control byte
  logic                       x_acc;
  logic                       x_wait;
  logic                       x_only;  // accumulate-only read or parity program: no list
  logic                       x_bad;

  always_comb begin
    op_ok    = 1'b1;
    is_data  = 1'b0;
    is_raw   = 1'b0;
    is_cb    = 1'b0;
    cls      = CLS_OTHER;
    cmd      = '0;
    cmd.kind = IDN_NOP_RESET;
    case (hdr.opcode)
      IDN_OPC_READ: begin
        cmd.kind = IDN_NOP_READ;
        is_data  = 1'b1;
        cls      = CLS_READ;
      end
      IDN_OPC_PROGRAM: begin
        cmd.kind = IDN_NOP_PROGRAM;
        is_data  = 1'b1;
        cls      = CLS_PROG;
      end
      IDN_OPC_ERASE: begin
        cmd.kind = IDN_NOP_ERASE;
        cls      = CLS_ERASE;
      end
      IDN_OPC_RESET:       cmd.kind = IDN_NOP_RESET;
      IDN_OPC_READ_ID:     cmd.kind = IDN_NOP_READ_ID;
      IDN_OPC_READ_STATUS: cmd.kind = IDN_NOP_READ_STATUS;
      IDN_OPC_SET_FEAT:    cmd.kind = IDN_NOP_SET_FEAT;
      IDN_OPC_GET_FEAT:    cmd.kind = IDN_NOP_GET_FEAT;
      IDN_OPC_RAW_READ: begin
        cmd.kind = IDN_NOP_READ;
        is_data  = 1'b1;
        is_raw   = 1'b1;
        cls      = CLS_READ;
      end
      IDN_OPC_RAW_PROGRAM: begin
        cmd.kind = IDN_NOP_PROGRAM;
        is_data  = 1'b1;
        is_raw   = 1'b1;
        cls      = CLS_PROG;
      end
      IDN_OPC_XOR_READOUT: begin
        cmd.kind = IDN_NOP_READ;  // charged as a read; never sent to a die
        cls      = CLS_READ;
      end
      IDN_OPC_COPYBACK: begin
        cmd.kind = IDN_NOP_COPYBACK;  // completes as a program
        is_cb    = 1'b1;
        cls      = CLS_PROG;
      end
      default:             op_ok = 1'b0;
    endcase
    is_ro              = (hdr.opcode == IDN_OPC_XOR_READOUT);
    is_plane           = is_data || is_cb || (hdr.opcode == IDN_OPC_ERASE);
    cmd.tag            = hdr.tag;
    cmd.raw            = is_raw;
    cmd.die            = IDN_DIE_W'(hdr.die);
    cmd.plane_mask     = hdr.plane_mask[1:0];
    cmd.block          = hdr.block;
    cmd.page           = hdr.page;
    cmd.sect_mask      = hdr.sect_mask;
    cmd.t              = IDN_T_W'(hdr.t);
    cmd.retry.en       = hdr.retry_ctl[7];
    cmd.retry.attempts = hdr.retry_ctl[IDN_RETRY_W-1:0];
    cmd.retry.first    = hdr.retry_first[IDN_RETRY_W-1:0];
    cmd.feat_addr      = hdr.feat_addr;
    cmd.feat_data      = hdr.sect_mask;  // set features: P1..P4
    if (is_cb) begin
      cmd.dst_die   = IDN_DIE_W'(dst.die);
      cmd.dst_block = dst.block;
      cmd.dst_page  = dst.page;
      cmd.dst_t     = IDN_T_W'(dst.t);
    end
  end

  // Copyback destination: die and t in range, page within the page bits, reserved bytes 17,
  // 23 and 24..63 zero. Of the source it is compared only for a copyback onto its own
  // source page (same die, block and page: the scheduler would order the program behind
  // the read of the same block while the read's data waits for the program); that compare
  // is registered on its own and joins the result in stage 2.
  always_comb begin
    cb_bad = (32'(dst.die) >= NDIES);
    cb_bad |= (32'(dst.t) < CFG.T_MIN) || (32'(dst.t) > CFG.T_MAX);
    cb_bad |= ((dst.page >> page_bits_i) != '0);
    cb_bad |= (dst.rsvd17 != '0) || (dst.rsvd23 != '0);
    cb_bad |= (desc_i[511:CB_RSVD_LSB] != CB_RSVD_W'(0));
  end

  assign cb_self = (dst.die == hdr.die) && (IDN_BLOCK_W'(dst.block) == IDN_BLOCK_W'(hdr.block)) &&
      (IDN_PAGE_W'(dst.page) == IDN_PAGE_W'(hdr.page));

  // Sectors that the plane mask allows.
  always_comb begin
    allowed = '0;
    for (int unsigned p = 0; p < CFG.PLANES; p++) begin
      if (hdr.plane_mask[p]) begin
        allowed[IDN_SPP_MAX*p+:IDN_SPP_MAX] = IDN_SPP_MAX'((1 << SPP) - 1);
      end
    end
  end

  // XOR control: a read or a program with ECC takes xop 0..2 and clear with an accumulate
  // (not on a parity program); an XOR read-out takes a context only; every other opcode
  // but set and get features and read ID has the byte zero. A context the block does not
  // have is invalid (with no XOR contexts every XOR operation is).
  always_comb begin
    logic is_rd;
    logic is_pg;
    logic feat;  // byte 15 is the feature address or the read ID address byte
    feat   = (hdr.opcode == IDN_OPC_SET_FEAT) || (hdr.opcode == IDN_OPC_GET_FEAT) ||
        (hdr.opcode == IDN_OPC_READ_ID);
    is_rd = (hdr.opcode == IDN_OPC_READ);
    is_pg = (hdr.opcode == IDN_OPC_PROGRAM);
    x_ok = is_rd || is_pg || is_ro;
    x_acc = (is_rd && (xctl.xop != IDN_XOP_NONE)) || (is_pg && (xctl.xop == IDN_XOP_ACC));
    x_wait = is_ro || (is_pg && (xctl.xop == IDN_XOP_ONLY));
    x_only = (is_rd || is_pg) && (xctl.xop == IDN_XOP_ONLY);
    x_bad = 1'b0;
    x_bad |= !x_ok && !feat && (xctl != '0);
    x_bad |= x_ok && ((xctl.rsvd != '0) || (xctl.xop == 2'd3));
    x_bad |= x_ok && ((xctl != '0) || is_ro) && !XCTX_MASK[xctl.ctx];
    x_bad |= x_ok && xctl.clear && ((xctl.xop == IDN_XOP_NONE) || (is_pg && x_only));
    x_bad |= is_ro && ((xctl.xop != IDN_XOP_NONE) || xctl.clear);
    x_bad |= !XPRG && is_pg && (xctl != '0);
    x_bad |= !XRO && is_ro;
  end

  idn_popcount #(
      .WIDTH(IDN_SMASK_W)
  ) u_nsec (
      .in_i (hdr.sect_mask),
      .cnt_o(nsec)
  );

  // Scatter list: segments up to the first zero length; each 1..64 seg_units.
  always_comb begin
    logic alive;
    alive = 1'b1;
    seg_units = '0;
    seg_bad = 1'b0;
    for (int unsigned j = 0; j < IDN_SEGS; j++) begin
      alive = alive && (desc_i.seg[j].len != '0);
      if (alive) begin
        seg_units = seg_units + UNITS_W'(desc_i.seg[j].len);
        seg_bad   = seg_bad || (desc_i.seg[j].len > SEG_LEN_MAX);
      end
    end
  end

  // Raw sector stride: A(t) = S + 8 + ceil(m * t / 8) bytes, rounded up to 64 bytes.
  always_comb begin
    area   = AREA_W'(CFG.SECTOR_BYTES + IDN_META_BYTES) +
        AREA_W'((AREA_W'(CFG.GF_M) * AREA_W'(hdr.t[IDN_T_W-1:0]) + AREA_W'(7)) >> 3);
    stride = is_raw ? SU_W'((area + AREA_W'(UNIT - 1)) >> $clog2(UNIT)) : SU_W'(SEC_UNITS);
  end

  always_comb begin
    bad1 = !op_ok;
    bad1 |= (32'(hdr.tag) >= CFG.NUM_TAGS);
    bad1 |= !is_ro && (32'(hdr.die) >= NDIES);  // a read-out has no die
    bad1 |= x_bad;
    // Reserved bits
    bad1 |= (hdr.flags[3:1] != '0) || (hdr.plane_mask[7:2] != '0) ||
        (hdr.retry_ctl[6:4] != '0) || (hdr.retry_first[7:4] != '0);
    // Planes
    bad1 |= is_plane && ((hdr.plane_mask[1:0] == '0) || ((CFG.PLANES < 2) && hdr.plane_mask[1]));
    // t and sectors (raw sectors need t too: it sets their stride and size); a copyback's
    // source as a read's
    bad1 |= (is_data || is_cb) && ((32'(hdr.t) < CFG.T_MIN) || (32'(hdr.t) > CFG.T_MAX));
    bad1 |= (is_data || is_cb) && ((hdr.sect_mask == '0) || ((hdr.sect_mask & ~allowed) != '0));
    // Page within the page bits of the row address
    bad1 |= (is_data || is_cb) && ((hdr.page >> page_bits_i) != '0);
    // Copyback destination and reserved bytes (no scatter list: stage 2 passes)
    bad1 |= is_cb && cb_bad;
    bad1 |= is_data && !x_only && seg_bad;
    // XOR read-out: plane and sector masks as for a read, the scatter list it writes
    bad1 |= is_ro && ((hdr.plane_mask[1:0] == '0) || ((CFG.PLANES < 2) && hdr.plane_mask[1]));
    bad1 |= is_ro && ((hdr.sect_mask == '0) || ((hdr.sect_mask & ~allowed) != '0));
    bad1 |= is_ro && seg_bad;
  end

  logic               s1_valid_q;
  logic               s1_bad_q;
  logic               s1_self_q;  // a copyback onto its own source page
  logic               s1_data_q;
  logic [ NSEC_W-1:0] s1_nsec_q;
  logic [UNITS_W-1:0] s1_units_q;
  logic [   SU_W-1:0] s1_stride_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      valid_o    <= 1'b0;
    end else begin
      s1_valid_q <= start_i;
      if (start_i) begin
        valid_o <= 1'b0;
      end else if (s1_valid_q) begin
        valid_o <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      s1_bad_q        <= bad1;
      s1_self_q       <= is_cb && cb_self;
      s1_data_q       <= (is_data && !x_only) || is_ro;  // commands whose list is checked
      s1_nsec_q       <= nsec;
      s1_units_q      <= seg_units;
      s1_stride_q     <= stride;
      cmd_o           <= cmd;
      cls_o           <= cls;
      irq_o           <= hdr.flags[IDN_FLAG_IRQ];
      sgl_o.xctl      <= x_ok ? xctl : '0;  // zero where byte 15 is an address
      sgl_o.sect_mask <= hdr.sect_mask;
      xacc_o          <= x_acc;
      xwait_o         <= x_wait;
      xro_o           <= is_ro;
      cb_o            <= is_cb;
      cb_same_o       <= is_cb && (dst.die == hdr.die);
      sgl_o.seg       <= desc_i.seg;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: scatter list length against the bytes the sectors need
  // ---------------------------------------------------------------------------------------
  logic [NEED_W-1:0] need;
  assign need = NEED_W'(s1_nsec_q) * NEED_W'(s1_stride_q);

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      invalid_o <= s1_bad_q || s1_self_q || (s1_data_q && (NEED_W'(s1_units_q) < need));
    end
  end

`ifndef SYNTHESIS
  a_one_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q |-> !start_i);
`endif

endmodule
