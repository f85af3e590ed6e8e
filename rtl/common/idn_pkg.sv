// idn_pkg: shared definitions of the Idaho-NFC NAND flash controller.
// Function: the configuration struct with the two shipped configurations, the derived sizes,
//   the architectural field widths, the encodings of opcodes, operation kinds and status codes,
//   the bit-exact descriptor and completion formats, and every inter-unit struct whose width
//   does not depend on the configuration. Structs whose width depends on the configuration
//   (AXI data, buffer words, lane blocks, syndromes, PHY lanes) are declared by the macros in
//   idn_typedefs.svh from a CFG value.
// Latency, handshakes: none (definitions only).
package idn_pkg;

  // ---------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    int unsigned NUM_CH;         // NAND channels
    int unsigned DIES_PER_CH;    // dies per channel (power of two)
    int unsigned AXI_DW;         // AXI data width in bits; also the buffer word width
    int unsigned AXI_AW;         // AXI address width in bits
    int unsigned AXI_IDW;        // AXI ID width in bits
    int unsigned AXI_MAX_RD;     // outstanding AXI reads, each on its own ID
    int unsigned AXI_MAX_WR;     // outstanding AXI writes, each on its own ID
    int unsigned NUM_TAGS;       // queued commands (tag table entries)
    int unsigned NUM_SQ;         // submission rings
    int unsigned NUM_CQ;         // completion rings
    int unsigned PREFETCH;       // descriptors held in the prefetch buffer
    int unsigned NUM_LANES;      // codec lanes
    int unsigned LANE_W;         // codec lane width p in bits per cycle
    int unsigned NUM_SOLVERS;    // key equation solvers
    int unsigned SOLVER_PE;      // processing elements per solver (fold width W)
    int unsigned GF_M;           // Galois field degree m
    int unsigned SECTOR_BYTES;   // user data bytes per sector S
    int unsigned T_MIN;          // smallest t
    int unsigned T_MAX;          // largest t
    int unsigned PAGE_BYTES;     // user data bytes per page and plane
    int unsigned PLANES;         // planes per die
    int unsigned BUF_SECTORS;    // buffer slots
    int unsigned BUF_BANKS;      // single-port buffer banks
    int unsigned DIE_Q_DEPTH;    // entries per die queue
    int unsigned PHY_BEATS;      // DQ beats per core cycle per channel
    int unsigned RETRY_ENTRIES;  // read-retry table entries
  } idn_cfg_t;

  localparam idn_cfg_t IDN_CFG_DATACENTER = '{
      NUM_CH: 8,
      DIES_PER_CH: 4,
      AXI_DW: 512,
      AXI_AW: 48,
      AXI_IDW: 5,
      AXI_MAX_RD: 32,
      AXI_MAX_WR: 16,
      NUM_TAGS: 256,
      NUM_SQ: 4,
      NUM_CQ: 4,
      PREFETCH: 8,
      NUM_LANES: 4,
      LANE_W: 64,
      NUM_SOLVERS: 4,
      SOLVER_PE: 37,
      GF_M: 14,
      SECTOR_BYTES: 1024,
      T_MIN: 4,
      T_MAX: 72,
      PAGE_BYTES: 16384,
      PLANES: 2,
      BUF_SECTORS: 384,
      BUF_BANKS: 4,
      DIE_Q_DEPTH: 8,
      PHY_BEATS: 4,
      RETRY_ENTRIES: 16
  };

  // datacenter with 2 KiB sectors over GF(2^15) and eight PHY beats per cycle: the same
  // buffer bytes in 192 slots, eight 64-bit lanes for 64 B/cycle of codeword, and five
  // solvers of 37 PEs (two passes per iteration at t = 72, about 146 cycles per sector,
  // against one sector per 34 cycles at full read rate; sizing in the codec chapter).
  localparam idn_cfg_t IDN_CFG_DATACENTER_2K = '{
      NUM_CH: 8,
      DIES_PER_CH: 4,
      AXI_DW: 512,
      AXI_AW: 48,
      AXI_IDW: 5,
      AXI_MAX_RD: 32,
      AXI_MAX_WR: 16,
      NUM_TAGS: 256,
      NUM_SQ: 4,
      NUM_CQ: 4,
      PREFETCH: 8,
      NUM_LANES: 8,
      LANE_W: 64,
      NUM_SOLVERS: 5,
      SOLVER_PE: 37,
      GF_M: 15,
      SECTOR_BYTES: 2048,
      T_MIN: 4,
      T_MAX: 72,
      PAGE_BYTES: 16384,
      PLANES: 2,
      BUF_SECTORS: 192,
      BUF_BANKS: 4,
      DIE_Q_DEPTH: 8,
      PHY_BEATS: 8,
      RETRY_ENTRIES: 16
  };

  localparam idn_cfg_t IDN_CFG_BOOT = '{
      NUM_CH: 2,
      DIES_PER_CH: 2,
      AXI_DW: 64,
      AXI_AW: 48,
      AXI_IDW: 5,
      AXI_MAX_RD: 32,
      AXI_MAX_WR: 16,
      NUM_TAGS: 16,
      NUM_SQ: 4,
      NUM_CQ: 4,
      PREFETCH: 4,
      NUM_LANES: 1,
      LANE_W: 16,
      NUM_SOLVERS: 1,
      SOLVER_PE: 5,
      GF_M: 13,
      SECTOR_BYTES: 512,
      T_MIN: 4,
      T_MAX: 8,
      PAGE_BYTES: 2048,
      PLANES: 2,
      BUF_SECTORS: 16,
      BUF_BANKS: 2,
      DIE_Q_DEPTH: 8,
      PHY_BEATS: 4,
      RETRY_ENTRIES: 16
  };

  // ---------------------------------------------------------------------------------------
  // Architectural field widths (fixed by the descriptor and completion formats; a
  // configuration uses the low values of each field)
  // ---------------------------------------------------------------------------------------
  localparam int unsigned IDN_TAG_W = 8;  // tag, up to 256 commands
  localparam int unsigned IDN_DIE_W = 5;  // global die index, up to 32 dies
  localparam int unsigned IDN_CH_W = 3;  // channel index, up to 8 channels
  localparam int unsigned IDN_LDIE_W = 3;  // die within a channel, up to 8
  localparam int unsigned IDN_BLOCK_W = 16;  // block within a plane
  localparam int unsigned IDN_PAGE_W = 16;  // page within a block
  localparam int unsigned IDN_PLANES_MAX = 2;
  localparam int unsigned IDN_SPP_MAX = 16;  // sectors per page and plane
  localparam int unsigned IDN_SMASK_W = IDN_PLANES_MAX * IDN_SPP_MAX;  // 32
  localparam int unsigned IDN_SECT_W = 5;  // sector index in a two-plane page
  localparam int unsigned IDN_T_W = 7;  // t, 0..127
  localparam int unsigned IDN_SLOT_W = 10;  // buffer slot index, up to 1024 slots
  localparam int unsigned IDN_ADDR_W = 48;  // host address
  localparam int unsigned IDN_SEGS = 8;  // scatter segments per descriptor
  localparam int unsigned IDN_SEG_UNIT = 64;  // scatter segment granule in bytes
  localparam int unsigned IDN_SEG_LEN_W = 7;  // segment length in 64-byte units, 0..64
  localparam int unsigned IDN_SEG_ADDR_W = 41;  // segment address bits [46:6]
  localparam int unsigned IDN_DESC_BYTES = 64;
  localparam int unsigned IDN_CPL_BYTES = 16;
  localparam int unsigned IDN_RING_W = 2;  // ring index, four rings
  localparam int unsigned IDN_RIDX_W = 16;  // ring entry index (ring size up to 64 Ki)
  localparam int unsigned IDN_RETRY_W = 4;  // retry table index and attempt count
  localparam int unsigned IDN_ZCNT_W = 14;  // zero-bit count of one sector area
  localparam int unsigned IDN_CBITS_W = 8;  // corrected bits of one sector
  localparam int unsigned IDN_CTOT_W = 16;  // corrected bits of one command
  localparam int unsigned IDN_TMR_W = 32;  // timeout counters in core cycles
  localparam int unsigned IDN_TIM_W = 16;  // NAND timing registers in core cycles
  localparam int unsigned IDN_ATAG_W = 32;  // physical address tag in the metadata
  localparam int unsigned IDN_CRC_W = 32;
  localparam int unsigned IDN_NSTAT_W = 8;  // NAND status byte
  localparam int unsigned IDN_FEAT_W = 32;  // four feature parameter bytes
  localparam int unsigned IDN_META_BYTES = 8;  // address tag and CRC-32 after the data
  localparam int unsigned IDN_APB_AW = 16;
  localparam int unsigned IDN_APB_DW = 32;
  localparam int unsigned IDN_AXI_BURST_MAX = 256;  // AXI4 INCR beats
  localparam int unsigned IDN_AXI_4K = 4096;
  localparam int unsigned IDN_MBEATS_W = 10;  // memory client request length, 1..512 beats
  localparam int unsigned IDN_MCTX_W = 24;  // memory client context, defined by the client
  localparam int unsigned IDN_BWORD_W = 7;  // word index in a buffer slot, up to 128
  localparam int unsigned IDN_EBLK_W = 10;  // lane block index in a codeword
  localparam int unsigned IDN_PHY_LAT_MAX = 8;  // PHY read-return latency, core cycles

  // Primitive polynomials of the fields, without the x^m term, bit i = coefficient of x^i.
  //   GF(2^13): x^13 + x^4 + x^3 + x + 1
  //   GF(2^14): x^14 + x^10 + x^6 + x + 1
  //   GF(2^15): x^15 + x + 1
  localparam logic [14:0] IDN_GF13_POLY = 15'h001B;
  localparam logic [14:0] IDN_GF14_POLY = 15'h0443;
  localparam logic [14:0] IDN_GF15_POLY = 15'h0003;

  // CRC-32 over data and metadata: the IEEE 802.3 polynomial in reflected form, initial
  // value and final XOR all ones (the zlib crc32 function), stored little-endian.
  localparam logic [31:0] IDN_CRC32_POLY_REFL = 32'hEDB88320;

  // Scrambler: Fibonacci LFSR x^32 + x^22 + x^2 + x + 1, seeded per sector (see the
  // specification, on-flash format chapter).
  localparam logic [31:0] IDN_SCR_TAPS = 32'h8020_0003;

  // ---------------------------------------------------------------------------------------
  // Derived sizes (constant functions of the configuration; used at elaboration only)
  // ---------------------------------------------------------------------------------------
  function automatic int unsigned idn_num_dies(idn_cfg_t c);
    return c.NUM_CH * c.DIES_PER_CH;
  endfunction

  function automatic int unsigned idn_spp(idn_cfg_t c);  // sectors per page and plane
    return c.PAGE_BYTES / c.SECTOR_BYTES;
  endfunction

  function automatic int unsigned idn_parity_bytes(idn_cfg_t c, int unsigned t);
    return (c.GF_M * t + 7) / 8;
  endfunction

  // Bytes of one sector area on flash at a given t: data, metadata, parity.
  function automatic int unsigned idn_area_bytes(idn_cfg_t c, int unsigned t);
    return c.SECTOR_BYTES + IDN_META_BYTES + idn_parity_bytes(c, t);
  endfunction

  function automatic int unsigned idn_word_bytes(idn_cfg_t c);
    return c.AXI_DW / 8;
  endfunction

  // Buffer words per slot: the sector area at T_MAX rounded up to whole words.
  function automatic int unsigned idn_slot_words(idn_cfg_t c);
    return (idn_area_bytes(c, c.T_MAX) + idn_word_bytes(c) - 1) / idn_word_bytes(c);
  endfunction

  function automatic int unsigned idn_data_words(idn_cfg_t c);
    return c.SECTOR_BYTES / idn_word_bytes(c);
  endfunction

  // Codeword bits as stored: n' = 8 * area bytes (see the BCH chapter: the pad bits of the
  // last parity byte make the stored stream the codeword times x^e, still a codeword).
  function automatic int unsigned idn_stored_bits(idn_cfg_t c, int unsigned t);
    return 8 * idn_area_bytes(c, t);
  endfunction

  function automatic int unsigned idn_lane_blocks_max(idn_cfg_t c);
    return (idn_stored_bits(c, c.T_MAX) + c.LANE_W - 1) / c.LANE_W;
  endfunction

  // Sector formats of the specification: 512 B over GF(2^13), 1 KiB over GF(2^14), 2 KiB
  // over GF(2^15). Part of idn_cfg_ok, so every module checks it.
  function automatic bit idn_sector_fmt_ok(idn_cfg_t c);
    return ((c.GF_M == 13) && (c.SECTOR_BYTES == 512)) ||
           ((c.GF_M == 14) && (c.SECTOR_BYTES == 1024)) ||
           ((c.GF_M == 15) && (c.SECTOR_BYTES == 2048));
  endfunction

  // Checks every module may call at elaboration. Returns 1 when the configuration is legal.
  function automatic bit idn_cfg_ok(idn_cfg_t c);
    bit ok;
    ok = 1'b1;
    ok &= (c.NUM_CH >= 1) && (c.NUM_CH <= 8);
    ok &= (c.DIES_PER_CH >= 1) && (c.DIES_PER_CH <= 8);
    ok &= ((c.DIES_PER_CH & (c.DIES_PER_CH - 1)) == 0);
    ok &= (idn_num_dies(c) <= 32);
    ok &= (c.AXI_DW >= 64) && (c.AXI_DW <= 1024) && ((c.AXI_DW & (c.AXI_DW - 1)) == 0);
    ok &= (c.AXI_AW == IDN_ADDR_W);
    ok &= ((1 << c.AXI_IDW) >= c.AXI_MAX_RD) && ((1 << c.AXI_IDW) >= c.AXI_MAX_WR);
    ok &= (c.NUM_TAGS >= 2) && (c.NUM_TAGS <= 256);
    ok &= ((c.NUM_TAGS & (c.NUM_TAGS - 1)) == 0);
    ok &= (c.NUM_SQ == 4) && (c.NUM_CQ == 4);
    ok &= (c.LANE_W % 8 == 0) && (c.AXI_DW % c.LANE_W == 0);
    ok &= (c.T_MIN >= 1) && (c.T_MIN <= c.T_MAX) && (c.T_MAX < (1 << IDN_T_W));
    ok &= (c.GF_M >= 13) && (c.GF_M <= 15);
    ok &= idn_sector_fmt_ok(c);
    ok &= (c.PAGE_BYTES % c.SECTOR_BYTES == 0);
    ok &= (idn_spp(c) <= IDN_SPP_MAX);
    ok &= (c.PLANES >= 1) && (c.PLANES <= IDN_PLANES_MAX);
    ok &= (c.SECTOR_BYTES % idn_word_bytes(c) == 0);
    ok &= (c.BUF_SECTORS >= idn_spp(c) * c.PLANES) && (c.BUF_SECTORS < (1 << IDN_SLOT_W));
    ok &= ((c.BUF_BANKS & (c.BUF_BANKS - 1)) == 0);
    ok &= (c.PHY_BEATS == 4) || (c.PHY_BEATS == 8);
    ok &= (c.RETRY_ENTRIES == 16);
    ok &= (c.SOLVER_PE >= 1) && ((c.T_MAX + 1 + c.SOLVER_PE - 1) / c.SOLVER_PE <= 2);
    return ok;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Descriptor opcodes (descriptor byte 0, bits [3:0])
  // ---------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    IDN_OPC_READ        = 4'h1,
    IDN_OPC_PROGRAM     = 4'h2,
    IDN_OPC_ERASE       = 4'h3,
    IDN_OPC_RESET       = 4'h4,
    IDN_OPC_READ_ID     = 4'h5,
    IDN_OPC_READ_STATUS = 4'h6,
    IDN_OPC_SET_FEAT    = 4'h7,
    IDN_OPC_GET_FEAT    = 4'h8,
    IDN_OPC_RAW_READ    = 4'h9,
    IDN_OPC_RAW_PROGRAM = 4'hA,
    IDN_OPC_XOR_READOUT = 4'hB,  // no NAND operation: an XOR context to host memory
    IDN_OPC_COPYBACK    = 4'hC   // read, decode and re-encode into another page; no host data
  } idn_opc_e;

  // Completion status codes (completion byte 1)
  typedef enum logic [7:0] {
    IDN_ST_OK           = 8'h00,  // success (sectors may be corrected or erased)
    IDN_ST_INVALID      = 8'h01,  // descriptor field out of range; never reached a die
    IDN_ST_UNCORR       = 8'h02,  // uncorrectable sectors remain after the retry policy
    IDN_ST_PROG_FAIL    = 8'h03,  // program status fail (plane mask in the result)
    IDN_ST_ERASE_FAIL   = 8'h04,  // erase status fail (plane mask in the result)
    IDN_ST_TIMEOUT      = 8'h05,  // the operation timed out; the channel was reset
    IDN_ST_RESET_ABORT  = 8'h06,  // program or erase cut by a channel reset
    IDN_ST_AXI_ERR      = 8'h07,  // SLVERR or DECERR on a data transfer
    IDN_ST_ABORTED      = 8'h08,  // aborted by tag
    IDN_ST_XOR_POISONED = 8'h09   // parity program or read-out of a poisoned XOR context
  } idn_status_e;

  // NAND operation kinds carried from the front end through the scheduler to a sequencer
  typedef enum logic [3:0] {
    IDN_NOP_READ        = 4'd0,
    IDN_NOP_PROGRAM     = 4'd1,
    IDN_NOP_ERASE       = 4'd2,
    IDN_NOP_RESET       = 4'd3,
    IDN_NOP_READ_ID     = 4'd4,
    IDN_NOP_READ_STATUS = 4'd5,
    IDN_NOP_SET_FEAT    = 4'd6,
    IDN_NOP_GET_FEAT    = 4'd7,
    IDN_NOP_SUSPEND     = 4'd8,  // scheduler-issued: suspend the die's program or erase
    IDN_NOP_RESUME      = 4'd9,  // scheduler-issued: resume it
    // Front end -> scheduler and the recovery engine's snoop only (never in an idn_op_t):
    // a copyback, entered by the scheduler as a read entry and a program entry of one tag.
    IDN_NOP_COPYBACK    = 4'd10
  } idn_nop_e;

  // Opcode table entries (register file, one byte and an enable bit each)
  typedef enum logic [4:0] {
    IDN_OPT_RESET        = 5'd0,   // FFh
    IDN_OPT_READ_ID      = 5'd1,   // 90h
    IDN_OPT_READ_STATUS  = 5'd2,   // 70h
    IDN_OPT_READ_STAT_EN = 5'd3,   // 78h read status enhanced
    IDN_OPT_READ_1       = 5'd4,   // 00h
    IDN_OPT_READ_2       = 5'd5,   // 30h
    IDN_OPT_CACHE_SEQ    = 5'd6,   // 31h cache read (random cache read after 00h-addr)
    IDN_OPT_CACHE_END    = 5'd7,   // 3Fh cache read end
    IDN_OPT_READ_2PLANE  = 5'd8,   // 32h two-plane read first plane confirm
    IDN_OPT_CHG_COL_1    = 5'd9,   // 05h change read column
    IDN_OPT_CHG_COL_2    = 5'd10,  // E0h
    IDN_OPT_CHG_COL_EN   = 5'd11,  // 06h change read column enhanced (selects die/plane)
    IDN_OPT_PROG_1       = 5'd12,  // 80h
    IDN_OPT_PROG_2       = 5'd13,  // 10h
    IDN_OPT_PROG_2PLANE  = 5'd14,  // 11h
    IDN_OPT_CACHE_PROG   = 5'd15,  // 15h
    IDN_OPT_ERASE_1      = 5'd16,  // 60h
    IDN_OPT_ERASE_2      = 5'd17,  // D0h
    IDN_OPT_SET_FEAT     = 5'd18,  // EFh
    IDN_OPT_GET_FEAT     = 5'd19,  // EEh
    IDN_OPT_SUSPEND      = 5'd20,  // no default: disabled until written
    IDN_OPT_RESUME       = 5'd21,  // no default: disabled until written
    IDN_OPT_RETRY_FADDR  = 5'd22,  // read-retry feature address, no default
    IDN_OPT_CHG_WCOL     = 5'd23   // 85h change write column (program data input)
  } idn_opt_e;
  localparam int unsigned IDN_OPT_NUM = 24;

  typedef struct packed {
    logic       en;
    logic [7:0] code;
  } idn_opt_entry_t;

  function automatic idn_opt_entry_t idn_opt_reset_value(idn_opt_e idx);
    idn_opt_entry_t e;
    e.en = 1'b1;
    case (idx)
      IDN_OPT_RESET:        e.code = 8'hFF;
      IDN_OPT_READ_ID:      e.code = 8'h90;
      IDN_OPT_READ_STATUS:  e.code = 8'h70;
      IDN_OPT_READ_STAT_EN: e.code = 8'h78;
      IDN_OPT_READ_1:       e.code = 8'h00;
      IDN_OPT_READ_2:       e.code = 8'h30;
      IDN_OPT_CACHE_SEQ:    e.code = 8'h31;
      IDN_OPT_CACHE_END:    e.code = 8'h3F;
      IDN_OPT_READ_2PLANE:  e.code = 8'h32;
      IDN_OPT_CHG_COL_1:    e.code = 8'h05;
      IDN_OPT_CHG_COL_2:    e.code = 8'hE0;
      IDN_OPT_CHG_COL_EN:   e.code = 8'h06;
      IDN_OPT_PROG_1:       e.code = 8'h80;
      IDN_OPT_PROG_2:       e.code = 8'h10;
      IDN_OPT_PROG_2PLANE:  e.code = 8'h11;
      IDN_OPT_CACHE_PROG:   e.code = 8'h15;
      IDN_OPT_ERASE_1:      e.code = 8'h60;
      IDN_OPT_ERASE_2:      e.code = 8'hD0;
      IDN_OPT_SET_FEAT:     e.code = 8'hEF;
      IDN_OPT_GET_FEAT:     e.code = 8'hEE;
      IDN_OPT_CHG_WCOL:     e.code = 8'h85;
      default: begin
        e.en   = 1'b0;
        e.code = 8'h00;
      end
    endcase
    return e;
  endfunction

  // NAND status byte bits (ONFI read status)
  localparam int unsigned IDN_NST_FAIL = 0;  // FAIL of the last operation
  localparam int unsigned IDN_NST_FAILC = 1;  // FAILC of the previous cache operation
  localparam int unsigned IDN_NST_CSP = 3;  // command suspended
  localparam int unsigned IDN_NST_ARDY = 5;  // array ready
  localparam int unsigned IDN_NST_RDY = 6;  // ready for a command
  localparam int unsigned IDN_NST_WP_N = 7;  // not write protected

  // ---------------------------------------------------------------------------------------
  // Descriptor, 64 bytes, little-endian: byte i of the descriptor is bits [8i+7:8i].
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [IDN_SEG_ADDR_W-1:0] addr;  // bits [47:7]: host address bits [46:6]
    logic [IDN_SEG_LEN_W-1:0]  len;   // bits [6:0]: length in 64-byte units, 0 ends the list
  } idn_seg_t;  // 48 bits, six bytes

  // Header, 16 bytes. The packed order lists the most significant field first, so the
  // first field here sits in bytes 15..14 and opcode in byte 0.
  typedef struct packed {
    logic [7:0]             feat_addr;    // byte 15: feature address (set/get features),
                                          //   address byte (read ID), XOR control
                                          //   (idn_xor_ctl_t: read, program, XOR read-out)
    logic [7:0]             retry_first;  // byte 14: first retry table entry, bits [3:0]
    logic [7:0]             retry_ctl;    // byte 13: [7] retry enable, [3:0] attempts
    logic [7:0]             t;            // byte 12: correction strength t
    logic [IDN_SMASK_W-1:0] sect_mask;    // bytes 11..8: bit p*16+i = sector i of plane p;
                                          //   set features: the four parameter bytes
    logic [IDN_PAGE_W-1:0]  page;         // bytes 7..6
    logic [IDN_BLOCK_W-1:0] block;        // bytes 5..4: block within a plane
    logic [7:0]             plane_mask;   // byte 3: [1:0] planes, rest zero
    logic [7:0]             die;          // byte 2: global die index
    logic [7:0]             tag;          // byte 1
    logic [3:0]             flags;        // byte 0 [7:4]: [0] interrupt on completion
    logic [3:0]             opcode;       // byte 0 [3:0]: idn_opc_e
  } idn_desc_hdr_t;

  typedef struct packed {
    idn_seg_t [IDN_SEGS-1:0] seg;  // segment j in bytes 16+6j .. 21+6j
    idn_desc_hdr_t           hdr;  // bytes 0..15
  } idn_desc_t;  // 512 bits

  localparam int unsigned IDN_FLAG_IRQ = 0;

  // XOR control, descriptor byte 15 of a read, a program and an XOR read-out.
  typedef enum logic [1:0] {
    IDN_XOP_NONE = 2'd0,  // no XOR operation
    IDN_XOP_ACC  = 2'd1,  // read or program whose sector data also accumulates into the context
    IDN_XOP_ONLY = 2'd2   // read: accumulate-only (no host data, no scatter list);
                          // program: parity program (data from the context, no host data)
  } idn_xop_e;  // 3 is reserved: the descriptor is invalid

  typedef struct packed {
    logic       clear;  // [7]: clear the context first (with an accumulate only)
    logic [2:0] rsvd;   // [6:4]: zero
    logic [1:0] xop;    // [3:2]: idn_xop_e; zero on an XOR read-out (its opcode is the op)
    logic [1:0] ctx;    // [1:0]: context, below the configuration's XOR contexts
  } idn_xor_ctl_t;

  // Copyback destination, in descriptor bytes 16..23 (segment 0's place); bytes 24..63 zero.
  typedef struct packed {
    logic [7:0]             rsvd23;  // byte 23: zero
    logic [7:0]             t;       // byte 22: destination correction strength
    logic [IDN_PAGE_W-1:0]  page;    // bytes 21..20
    logic [IDN_BLOCK_W-1:0] block;   // bytes 19..18: block within a plane
    logic [7:0]             rsvd17;  // byte 17: zero
    logic [7:0]             die;     // byte 16: global destination die index
  } idn_cb_dst_t;  // 64 bits

  // Completion entry, 16 bytes, little-endian.
  typedef struct packed {
    logic                   phase;        // bit 127: flips on each wrap of the ring
    logic [6:0]             rsvd;         // bits 126..120, zero
    logic [IDN_CBITS_W-1:0] max_cbits;    // byte 14: most bits corrected in one sector
    logic [IDN_CTOT_W-1:0]  tot_cbits;    // bytes 13..12: bits corrected in the command
    logic [IDN_SMASK_W-1:0] erased_mask;  // bytes 11..8: sectors delivered as erased
    logic [IDN_SMASK_W-1:0] result;       // bytes 7..4: failed sector mask (read),
                                          //   plane mask (program or erase fail),
                                          //   ID / status / feature bytes (small results)
    logic [7:0]             retries;      // byte 3: read-retry attempts used
    logic [7:0]             sq;           // byte 2: submission ring of the command
    logic [7:0]             status;       // byte 1: idn_status_e
    logic [7:0]             tag;          // byte 0
  } idn_cpl_t;  // 128 bits

  // ---------------------------------------------------------------------------------------
  // Inter-unit structs of fixed width
  // ---------------------------------------------------------------------------------------
  typedef logic [IDN_TAG_W-1:0] idn_tag_t;
  typedef logic [IDN_SLOT_W-1:0] idn_slot_t;
  typedef logic [IDN_SMASK_W-1:0] idn_smask_t;
  typedef logic [IDN_SECT_W-1:0] idn_sect_t;
  typedef logic [IDN_T_W-1:0] idn_t_t;

  // Sector indices are dense (sector i of plane p is p * spp + i, the index of the address
  // tag and the scrambler seed); sector masks use bit p * IDN_SPP_MAX + i. spp: sectors per
  // page and plane of the configuration (idn_spp).
  function automatic idn_sect_t idn_sect_to_bit(int unsigned spp, idn_sect_t s);
    return (32'(s) >= spp) ? s + idn_sect_t'(IDN_SPP_MAX - spp) : s;
  endfunction

  function automatic idn_sect_t idn_bit_to_sect(int unsigned spp, idn_sect_t b);
    idn_sect_t i;
    i = b & idn_sect_t'(IDN_SPP_MAX - 1);
    return (32'(b) >= IDN_SPP_MAX) ? idn_sect_t'(spp) + i : i;
  endfunction

  typedef struct packed {
    logic                   en;
    logic [IDN_RETRY_W-1:0] attempts;  // attempts after the first read, 0..15
    logic [IDN_RETRY_W-1:0] first;     // first retry table entry
  } idn_retry_pol_t;

  // Front end -> die scheduler: one validated command (credited per die).
  typedef struct packed {
    idn_tag_t               tag;
    idn_nop_e               kind;
    logic                   raw;         // raw read or program: no codec, no scrambler
    logic [IDN_DIE_W-1:0]   die;
    logic [1:0]             plane_mask;
    logic [IDN_BLOCK_W-1:0] block;
    logic [IDN_PAGE_W-1:0]  page;
    idn_smask_t             sect_mask;   // selected sectors (reads and programs)
    idn_t_t                 t;
    idn_retry_pol_t         retry;
    logic [7:0]             feat_addr;
    logic [IDN_FEAT_W-1:0]  feat_data;
    // Copyback destination (kind IDN_NOP_COPYBACK; zero for other kinds). The source is die,
    // block, page and t above; plane and sector masks are the source's.
    logic [IDN_DIE_W-1:0]   dst_die;
    logic [IDN_BLOCK_W-1:0] dst_block;
    logic [IDN_PAGE_W-1:0]  dst_page;
    idn_t_t                 dst_t;
  } idn_cmd_t;

  // Physical address tag written in each sector's metadata and checked on read.
  typedef struct packed {
    logic [IDN_DIE_W-1:0]   die;    // [31:27]
    logic [IDN_SECT_W-1:0]  sect;   // [26:22]
    logic [5:0]             page;   // [21:16] page bits [5:0]
    logic [IDN_BLOCK_W-1:0] block;  // [15:0]
  } idn_atag_t;

  function automatic idn_atag_t idn_make_atag(logic [IDN_DIE_W-1:0] die,
                                              logic [IDN_BLOCK_W-1:0] block,
                                              logic [IDN_PAGE_W-1:0] page, idn_sect_t sect);
    idn_atag_t a;
    a.die   = die;
    a.sect  = sect;
    a.page  = page[5:0];
    a.block = block;
    return a;
  endfunction

  // Scrambler seed of one sector area. Never zero.
  function automatic logic [31:0] idn_scr_seed(logic [IDN_DIE_W-1:0] die,
                                               logic [IDN_BLOCK_W-1:0] block,
                                               logic [IDN_PAGE_W-1:0] page, idn_sect_t sect);
    logic [31:0] s;
    s = {die, sect, 6'h2A, block} ^ {page, 16'h0000} ^ 32'h9E37_79B9;
    if (s == 32'h0) s = 32'h1;
    return s;
  endfunction

  // Die scheduler -> channel sequencer: one NAND operation on one die. A merged two-plane
  // operation carries the tag of each plane; sectors of plane p belong to tag[p].
  typedef struct packed {
    idn_nop_e               kind;
    logic                   raw;
    logic                   cache;         // read: cache read follows; program: cache program
    logic                   retry;         // read-retry re-read (only failed sectors selected)
    logic [IDN_RETRY_W-1:0] retry_idx;     // retry table entry of the attempt (echoed)
    logic [IDN_LDIE_W-1:0]  ldie;          // die within the channel
    logic [1:0]             plane_mask;
    logic [IDN_BLOCK_W-1:0] block;
    logic [IDN_PAGE_W-1:0]  page;
    idn_smask_t             sect_mask;
    idn_t_t                 t;
    idn_tag_t [1:0]         tag;           // per plane
    idn_slot_t              head_slot;     // first slot of the reserved chain (reads, programs)
    idn_slot_t              head_slot_p1;  // merged two-plane program: plane 1's own chain
    logic [7:0]             feat_addr;
    logic [IDN_FEAT_W-1:0]  feat_data;
  } idn_op_t;

  // Channel sequencer -> die scheduler and recovery engine: operation events.
  typedef enum logic [2:0] {
    IDN_EV_DATA_DONE  = 3'd0,  // read: all data out of the die; program: data in, confirmed
    IDN_EV_OP_DONE    = 3'd1,  // operation finished; status byte valid
    IDN_EV_TIMEOUT    = 3'd2,  // operation timed out
    IDN_EV_SUSPENDED  = 3'd3,  // suspend took effect
    IDN_EV_RESUMED    = 3'd4,  // resume issued
    IDN_EV_RESET_DONE = 3'd5,  // channel reset finished (tRST waited on every die)
    IDN_EV_CUT        = 3'd6   // scheduler: operation removed by an abort, or a program or
                               // erase cut by a channel reset (complete as aborted/reset-abort)
  } idn_ev_e;

  typedef struct packed {
    idn_ev_e                ev;
    idn_nop_e               kind;
    logic [IDN_LDIE_W-1:0]  ldie;
    logic [1:0]             plane_mask;
    idn_tag_t [1:0]         tag;
    logic [IDN_NSTAT_W-1:0] nstat;        // final status byte (ORed over planes for FAIL)
    logic [1:0]             fail_planes;  // planes reporting FAIL (enhanced status)
    logic [IDN_FEAT_W-1:0]  result;       // read ID / get features bytes, status byte
    // Echo of the operation's retry and retry_idx: together they name the read-retry
    // attempt (first read: retry 0; attempt k: retry 1, entry first + k - 1), so an event
    // of an earlier attempt is told from the current one.
    logic                   retry;
    logic [IDN_RETRY_W-1:0] retry_idx;
  } idn_op_ev_t;

  // Recovery engine -> die scheduler: re-read the failed sectors of a read after setting the
  // read-retry feature to a table entry. The scheduler runs retries of a die exclusively and
  // restores the default read level (RETRY_DEFAULT) when done is set.
  typedef struct packed {
    idn_tag_t               tag;
    idn_smask_t             sect_mask;  // sectors to re-read
    logic [IDN_RETRY_W-1:0] retry_idx;  // retry table entry for this attempt
    logic                   done;       // no re-read: only restore the default read level
    // With done: the level was changed by the sequence (or the retry feature address is
    // enabled), so the restore runs even if the address is disabled meanwhile.
    logic                   restore;
  } idn_retry_req_t;

  // Die scheduler -> DMA: fetch the host data of a program into its reserved slot chain.
  typedef struct packed {
    idn_tag_t               tag;
    logic                   raw;
    idn_slot_t              head_slot;
    idn_smask_t             sect_mask;  // selected sectors of this tag (its planes only)
    idn_t_t                 t;
    logic [IDN_DIE_W-1:0]   die;
    logic [IDN_BLOCK_W-1:0] block;
    logic [IDN_PAGE_W-1:0]  page;
    // Copyback: the slots hold corrected source data. reenc: no AXI read, one encode job
    // per sector with the t and address tag above (the destination's). With reenc, discard:
    // no encode job, the chain is freed and prog_ready is answered with its error flag.
    logic                   reenc;
    logic                   discard;
  } idn_prog_fetch_t;

  // Recovery engine -> die scheduler: the outcome of a copyback's source read. ok: every
  // selected sector clean or corrected (the program entry's re-encode fetch follows);
  // otherwise the read failed or was aborted (discard fetch, no program).
  typedef struct packed {
    idn_tag_t tag;
    logic     ok;
  } idn_cb_done_t;

  // Buffer reservation (scheduler -> buffer manager), all-or-nothing, in arrival order.
  typedef struct packed {
    logic                prog;   // counts against the program quota
    logic [IDN_SECT_W:0] count;  // slots, 1..32
  } idn_res_req_t;

  typedef struct packed {
    idn_slot_t head_slot;  // chain of count slots linked by the next table
  } idn_res_rsp_t;

  typedef struct packed {
    logic      prog;  // the slot was counted against the program quota
    idn_slot_t slot;
  } idn_free_req_t;

  // Chain release (scheduler -> buffer manager): free a whole chain of count slots that no
  // client will free, e.g. the slots of a read that timed out before its data came out.
  typedef struct packed {
    idn_slot_t           head_slot;
    logic [IDN_SECT_W:0] count;      // slots, 1..32
  } idn_res_rel_t;

  // Codec jobs. A decode job is queued when a whole codeword has landed in its slot; an
  // encode job when a program sector's data has landed.
  typedef struct packed {
    idn_slot_t             slot;
    idn_tag_t              tag;
    idn_sect_t             sect;      // sector index in the two-plane page
    idn_t_t                t;
    logic [IDN_ZCNT_W-1:0] zero_cnt;  // zero bits on the raw (scrambled) side
    idn_atag_t             atag;      // expected physical address tag
    logic [IDN_CH_W-1:0]   ch;
    logic                  raw;       // raw read: no decode; the codec reports it CLEAN
    // Sector of an aborted read that is not decoded (its tag was aborted, or the channel cut
    // its data output before or during it): the codec reports it DROPPED at once, so every
    // selected sector of a read attempt has exactly one sector result and its slot is freed
    // by the recovery engine.
    logic                  drop;
  } idn_dec_job_t;

  // Context of one decoded sector inside the codec: travels with the syndromes, the locator
  // and the error blocks, so results may leave out of order and are matched by context.
  typedef struct packed {
    idn_dec_job_t         job;
    logic [IDN_CRC_W-1:0] crc_calc;     // CRC-32 computed over the raw data and metadata
    logic [IDN_CRC_W-1:0] crc_stored;   // CRC field as read
    idn_atag_t            atag_stored;  // address tag field as read
    logic                 clean;        // all syndromes zero
  } idn_dec_ctx_t;

  typedef struct packed {
    idn_slot_t slot;
    idn_tag_t  tag;
    idn_sect_t sect;
    idn_t_t    t;
    idn_atag_t atag;  // written into the metadata
  } idn_enc_job_t;

  typedef enum logic [2:0] {
    IDN_SR_CLEAN     = 3'd0,  // zero syndromes and checks passed
    IDN_SR_CORRECTED = 3'd1,  // corrected, checks passed
    IDN_SR_ERASED    = 3'd2,  // zero count at or below the threshold: deliver all ones
    IDN_SR_UNC_DEG   = 3'd3,  // locator degree above t
    IDN_SR_UNC_ROOTS = 3'd4,  // root count differs from the locator degree
    IDN_SR_UNC_CRC   = 3'd5,  // CRC-32 mismatch after correction
    IDN_SR_UNC_ATAG  = 3'd6,  // physical address tag mismatch
    IDN_SR_DROPPED   = 3'd7   // not decoded: sector of an aborted read (slot to be freed)
  } idn_sres_e;

  // Codec -> recovery engine: result of one decoded sector. Its slot holds the corrected
  // data (clean and corrected sectors).
  typedef struct packed {
    idn_slot_t              slot;
    idn_tag_t               tag;
    idn_sect_t              sect;
    idn_sres_e              res;
    logic [IDN_CBITS_W-1:0] cbits;  // bits corrected
  } idn_sec_res_t;

  typedef struct packed {
    idn_slot_t slot;
    idn_tag_t  tag;
    idn_sect_t sect;
  } idn_enc_done_t;

  // Recovery engine -> DMA: write one sector to host memory, then free its slot.
  typedef struct packed {
    idn_slot_t slot;
    idn_tag_t  tag;
    idn_sect_t sect;
    logic      erased;    // write all ones instead of the slot contents
    logic      raw;       // raw sector: the whole area, not only the data
    idn_t_t    t;         // raw: area size
    // No sector: the tag's command was stopped (abort or AXI error) and sends nothing more;
    // the DMA ends the tag's stop state and reports IDN_DEV_RELEASED once nothing of the tag
    // is in flight. Slot, sector and the other fields are unused.
    logic      stop_end;
    // XOR: the final sector of an accumulating read (every other selected sector delivered):
    // its last data word ends the accumulate (stream last).
    logic      xlast;
  } idn_deliver_t;

  // DMA -> recovery engine
  typedef enum logic [2:0] {
    IDN_DEV_DELIVERED = 3'd0,  // a sector's write response came back OK; slot freed
    IDN_DEV_PROG_READY = 3'd1,  // all sectors of a program are in the buffer and encoded
    IDN_DEV_AXI_ERR = 3'd2,  // SLVERR or DECERR on a data transfer of the tag
    IDN_DEV_DRAINED = 3'd3,  // after an AXI error or abort: nothing of the tag in flight
    IDN_DEV_RELEASED = 3'd4,  // answer to a release: every delivery of the tag retired
    IDN_DEV_XOR_POISON = 3'd5  // a parity program read a poisoned XOR context: no data moved
  } idn_dma_ev_e;

  typedef struct packed {
    idn_dma_ev_e ev;
    idn_tag_t    tag;
    idn_sect_t   sect;
  } idn_dma_ev_t;

  // Scatter list lookup (DMA -> front end tag table). The XOR control of the command
  // travels here: the DMA reads it per tag for deliveries and program fetches.
  typedef struct packed {
    idn_xor_ctl_t            xctl;       // descriptor byte 15 of a read, program, read-out
    idn_smask_t              sect_mask;  // the command's own sector mask
    idn_seg_t [IDN_SEGS-1:0] seg;
  } idn_sgl_t;

  // Recovery engine -> completion writer
  typedef struct packed {
    idn_tag_t               tag;
    idn_status_e            status;
    idn_smask_t             result;
    idn_smask_t             erased_mask;
    logic [IDN_CTOT_W-1:0]  tot_cbits;
    logic [IDN_CBITS_W-1:0] max_cbits;
    logic [7:0]             retries;
  } idn_cpl_req_t;

  // ---------------------------------------------------------------------------------------
  // Register file outputs and inputs (core domain)
  // ---------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    IDN_TIM_CA     = 4'd0,
    IDN_TIM_ADL    = 4'd1,
    IDN_TIM_WHR    = 4'd2,
    IDN_TIM_RHW    = 4'd3,
    IDN_TIM_CCS    = 4'd4,
    IDN_TIM_WB     = 4'd5,
    IDN_TIM_RR     = 4'd6,
    IDN_TIM_CS     = 4'd7,
    IDN_TIM_CH     = 4'd8,
    IDN_TIM_FEAT   = 4'd9,
    IDN_TIM_POLL_R = 4'd10,  // first status poll after a read confirm
    IDN_TIM_POLL_P = 4'd11,  // first status poll after a program confirm
    IDN_TIM_POLL_E = 4'd12,  // first status poll after an erase confirm
    IDN_TIM_POLL_I = 4'd13,  // interval between polls
    IDN_TIM_RST    = 4'd14   // wait after a reset command
  } idn_tim_e;
  localparam int unsigned IDN_TIM_NUM = 15;

  typedef enum logic [2:0] {
    IDN_TMO_READ  = 3'd0,
    IDN_TMO_PROG  = 3'd1,
    IDN_TMO_ERASE = 3'd2,
    IDN_TMO_RESET = 3'd3,
    IDN_TMO_OTHER = 3'd4
  } idn_tmo_e;
  localparam int unsigned IDN_TMO_NUM = 5;

  localparam int unsigned IDN_SUSP_RUN_W = 24;

  // Static control of the NAND side, codec and buffer (register file -> units).
  typedef struct packed {
    idn_opt_entry_t [IDN_OPT_NUM-1:0]      opt;
    logic [IDN_TIM_NUM-1:0][IDN_TIM_W-1:0] tim;
    logic [IDN_TMO_NUM-1:0][IDN_TMR_W-1:0] tmo;
    logic [3:0]                            page_bits;
    logic                                  scr_en;
    logic                                  susp_en;
    logic [IDN_SUSP_RUN_W-1:0]             susp_min_run;
    logic [3:0]                            susp_max;
    logic [IDN_ZCNT_W-1:0]                 erased_thresh;
    logic [IDN_SLOT_W-1:0]                 prog_quota;
    logic [15:0][IDN_FEAT_W-1:0]           retry_tab;
    logic [IDN_FEAT_W-1:0]                 retry_default;
  } idn_ctl_t;

  // Bandwidth regulator fields: rate in bytes per cycle with IDN_BKT_FRAC_W fraction bits,
  // burst limit in bytes, the charge of a command without data in bytes.
  localparam int unsigned IDN_BKT_FRAC_W = 16;
  localparam int unsigned IDN_BKT_RATE_W = 24;
  localparam int unsigned IDN_BKT_BURST_W = 24;
  localparam int unsigned IDN_BKT_CHG_W = 16;

  // Ring registers (register file -> front end), one per ring.
  typedef struct packed {
    logic [IDN_ADDR_W-1:0]      sq_base;
    logic [4:0]                 sq_size;        // log2 entries, 0 disabled
    logic [IDN_RIDX_W-1:0]      sq_tail;
    logic [7:0]                 sq_weight;
    logic                       sq_restart;     // pulse: firmware cleared SQ_CTRL.STOPPED
    logic [IDN_ADDR_W-1:0]      cq_base;
    logic [4:0]                 cq_size;
    logic [IDN_RIDX_W-1:0]      cq_head;
    logic                       cq_restart;     // pulse: firmware cleared CQ_CTRL.STOPPED
    // Bandwidth regulator of the ring: a read and a program token bucket.
    logic                       rd_bkt_en;
    logic [IDN_BKT_RATE_W-1:0]  rd_rate;        // bytes per cycle, IDN_BKT_FRAC_W fraction bits
    logic [IDN_BKT_BURST_W-1:0] rd_burst;       // bytes
    logic                       wr_bkt_en;
    logic [IDN_BKT_RATE_W-1:0]  wr_rate;
    logic [IDN_BKT_BURST_W-1:0] wr_burst;
    logic [IDN_BKT_CHG_W-1:0]   nodata_charge;  // bytes per command without data (global)
  } idn_ring_regs_t;

  // Ring status (front end -> register file), one per ring.
  typedef struct packed {
    logic [IDN_RIDX_W-1:0] sq_head;
    logic                  sq_stopped;
    logic [IDN_RIDX_W-1:0] cq_tail;
    logic                  cq_stopped;
  } idn_ring_stat_t;

  typedef enum logic [7:0] {
    IDN_ERR_NONE     = 8'd0,
    IDN_ERR_TAG_BUSY = 8'd1,
    IDN_ERR_SQ_FETCH = 8'd2,
    IDN_ERR_CQ_WRITE = 8'd3,
    IDN_ERR_DIE_TMO  = 8'd4
  } idn_err_e;

  // Error log event (front end or recovery engine -> register file), pulse.
  typedef struct packed {
    idn_err_e              code;
    idn_tag_t              tag;
    logic [IDN_RING_W-1:0] ring;
    logic [IDN_RIDX_W-1:0] ridx;
    logic [IDN_DIE_W-1:0]  die;
  } idn_err_ev_t;

  // Completion written (front end -> register file), pulse after the completion's own write
  // response: counts toward interrupt coalescing when irq is set.
  typedef struct packed {
    logic       irq;
    logic [2:0] cls;  // 0 read, 1 program, 2 erase, 3 other
    logic       err;  // status not OK
  } idn_cpl_ev_t;

  // ---------------------------------------------------------------------------------------
  // APB4 (host domain), fixed width
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic                  psel;
    logic                  penable;
    logic                  pwrite;
    logic [2:0]            pprot;
    logic [IDN_APB_AW-1:0] paddr;
    logic [IDN_APB_DW-1:0] pwdata;
    logic [3:0]            pstrb;
  } idn_apb_req_t;

  typedef struct packed {
    logic                  pready;
    logic                  pslverr;
    logic [IDN_APB_DW-1:0] prdata;
  } idn_apb_rsp_t;

  // Register access in the core domain (APB bridge -> register file), one at a time.
  typedef struct packed {
    logic                  write;
    logic [IDN_APB_AW-1:0] addr;
    logic [IDN_APB_DW-1:0] wdata;
    logic [3:0]            wstrb;
  } idn_reg_req_t;

  typedef struct packed {
    logic                  err;
    logic [IDN_APB_DW-1:0] rdata;
  } idn_reg_rsp_t;

  // AXI response codes
  localparam logic [1:0] IDN_AXI_OKAY = 2'b00;
  localparam logic [1:0] IDN_AXI_EXOKAY = 2'b01;
  localparam logic [1:0] IDN_AXI_SLVERR = 2'b10;
  localparam logic [1:0] IDN_AXI_DECERR = 2'b11;
  localparam logic [1:0] IDN_AXI_INCR = 2'b01;

  // ---------------------------------------------------------------------------------------
  // XOR engine (parity across dies): command, stream, poison, read-out and status ports.
  // The data word of the streams and of the read-out is the buffer word (buf_word_t); these
  // structs carry the rest, whose widths do not depend on the configuration.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned IDN_XCTX_MAX = 4;  // XOR contexts, at most
  localparam int unsigned IDN_XCTX_W = 2;  // context index
  localparam int unsigned IDN_XCNT_W = IDN_TAG_W + 1;  // outstanding accumulates, 0..256

  // XOR contexts of a configuration: four with eight channels (datacenter), one otherwise
  // (boot). Each context holds one two-plane page of sector data.
  function automatic int unsigned idn_xor_ctxs(idn_cfg_t c);
    return (c.NUM_CH >= 8) ? IDN_XCTX_MAX : 1;
  endfunction

  // Command operations
  typedef enum logic [1:0] {
    IDN_XOR_ACC     = 2'd0,  // register an accumulate (count + 1); clear first if clear set
    IDN_XOR_CLEAR   = 2'd1,  // all words of the context zero, poison and count reset
    IDN_XOR_READOUT = 2'd2   // the context to the read-out stream (or one poisoned beat)
  } idn_xor_op_e;

  typedef struct packed {
    idn_xor_op_e           op;
    logic [IDN_XCTX_W-1:0] ctx;
    logic                  clear;  // with IDN_XOR_ACC: the first accumulate of a stripe
    logic                  outc;   // with IDN_XOR_ACC: its outcome follows on the outcome port
  } idn_xor_cmd_t;

  // One stream word (beside its data word): sector i of the member page into sector i of
  // the context; last marks the final word of one registered accumulate.
  typedef struct packed {
    logic [IDN_XCTX_W-1:0]  ctx;
    idn_sect_t              sect;  // dense sector index p * SPP + i
    logic [IDN_BWORD_W-1:0] word;  // data word within the sector
    logic                   last;
  } idn_xor_sw_t;

  // Poison and outcome input: marks the context poisoned unless clean is set; cancel ends
  // the words of one registered accumulate that sends no further word (word count - 1);
  // done is the outcome of one accumulate registered with outc (outcome count - 1), its
  // poison applied in the same cycle.
  typedef struct packed {
    logic [IDN_XCTX_W-1:0] ctx;
    logic                  cancel;
    logic                  done;
    logic                  clean;   // no poison (an outcome OK, or no word reached the context)
  } idn_xor_poison_t;

  // One read-out beat (beside its data word). A poisoned context answers with one beat,
  // poison and last set, and no data (the data word is zero).
  typedef struct packed {
    idn_sect_t              sect;
    logic [IDN_BWORD_W-1:0] word;
    logic                   last;
    logic                   poison;
  } idn_xor_ro_t;

  // Per-context state as read in the status vector
  typedef enum logic [1:0] {
    IDN_XST_IDLE     = 2'd0,  // count zero, not poisoned
    IDN_XST_ACC      = 2'd1,  // count non-zero, not poisoned
    IDN_XST_POISONED = 2'd2   // poisoned (until the next clear)
  } idn_xor_state_e;

  // Front end -> XOR read-out unit: one XOR read-out (opcode 11) whose context count is
  // zero; its scatter list is in the tag table (idn_sgl_t of the tag).
  typedef struct packed {
    idn_tag_t              tag;
    logic [IDN_XCTX_W-1:0] ctx;
    idn_smask_t            sect_mask;  // selected context sectors (bit p * 16 + i)
    logic                  aborted;    // aborted before it left the front end: complete
                                       // ABORTED, no read (a parity program or a read-out)
  } idn_xro_req_t;

  typedef struct packed {
    idn_xor_state_e        state;
    logic                  busy;      // a clear or read-out of this context runs
    logic                  cnt_zero;  // no outstanding accumulate (words and outcomes)
    logic [IDN_XCNT_W-1:0] cnt;       // outstanding accumulates (the larger of the counts)
  } idn_xor_st_t;

endpackage
