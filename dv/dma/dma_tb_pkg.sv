// dma_tb_pkg: types, sizes and classes of the DMA unit bench.
// Function: declares the configuration-dependent types from the IDN_CFG define, the sizes the
//   bench derives from the specification (sector area, raw stride, slot words, ordinals,
//   dense sector indices) and includes the bench classes: host memory, command records,
//   scoreboard, the port models around idn_dma and the tests.
// Latency, handshakes: none.
`include "idn_typedefs.svh"

package dma_tb_pkg;

  import idn_pkg::*;

  localparam idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

  localparam int unsigned WB = CFG.AXI_DW / 8;  // bytes per buffer word and AXI beat
  localparam int unsigned SB = CFG.SECTOR_BYTES;
  localparam int unsigned SPP = idn_spp(CFG);
  localparam int unsigned SLOT_WORDS = idn_slot_words(CFG);
  localparam int unsigned DATA_WORDS = SB / WB;
  localparam int unsigned UNIT = IDN_SEG_UNIT;
  localparam int unsigned MAX_BEATS = IDN_AXI_4K / WB;  // longest memory request
  localparam int unsigned SEG_MAX = 64;  // largest segment length in units
  localparam int unsigned BUF_RD_LAT = 3;  // buffer read response after the grant
  localparam int unsigned NXT_LAT = 2;  // next-slot response after the grant
  localparam int unsigned SGL_LAT = 2;  // front end answers two cycles after the request
  localparam int unsigned MAX_RD_OUT = CFG.AXI_MAX_RD;
  localparam int unsigned MAX_WR_OUT = CFG.AXI_MAX_WR;
  // Cycles by which a decision already under way may trail an error or an abort: a piece
  // presented before the error stays valid until taken (valid/ready rule).
  localparam int unsigned SLACK = 3;
  localparam int unsigned MAX_ERRORS = 10;

  typedef enum int {
    OWN_NONE,
    OWN_PROG,
    OWN_DLV
  } own_e;

  // Owner of a 64-byte host unit or of a buffer slot.
  typedef struct {
    own_e kind;
    int   idx;   // record index in the scoreboard
    int   k;     // ordinal of the sector in its command
    int   uoff;  // host units: unit offset inside the sector
  } owner_t;

  function automatic int unsigned area_bytes(int unsigned t);
    return idn_area_bytes(CFG, t);
  endfunction

  // Host bytes one sector occupies in the command's buffer (raw: A(t) rounded to 64 bytes).
  function automatic int unsigned stride_bytes(bit raw, int unsigned t);
    if (!raw) return SB;
    return ((area_bytes(t) + UNIT - 1) / UNIT) * UNIT;
  endfunction

  // Bytes the sector moves: S data bytes, or the raw area A(t).
  function automatic int unsigned move_bytes(bit raw, int unsigned t);
    return raw ? area_bytes(t) : SB;
  endfunction

  function automatic int unsigned move_words(bit raw, int unsigned t);
    return (move_bytes(raw, t) + WB - 1) / WB;
  endfunction

  // Descriptor mask bit 16p+i <-> dense sector index p*SPP+i.
  function automatic int unsigned dense_of_bit(int unsigned b);
    return (b / IDN_SPP_MAX) * SPP + (b % IDN_SPP_MAX);
  endfunction

  function automatic int unsigned bit_of_dense(int unsigned d);
    return (d / SPP) * IDN_SPP_MAX + (d % SPP);
  endfunction

  function automatic int unsigned popcount_below(idn_smask_t m, int unsigned b);
    int unsigned n = 0;
    for (int unsigned i = 0; i < b; i++) n += m[i];
    return n;
  endfunction

  function automatic int unsigned popcount(idn_smask_t m);
    return popcount_below(m, IDN_SMASK_W);
  endfunction

  function automatic string ev_name(idn_dma_ev_e e);
    case (e)
      IDN_DEV_DELIVERED: return "DELIVERED";
      IDN_DEV_PROG_READY: return "PROG_READY";
      IDN_DEV_AXI_ERR: return "AXI_ERR";
      IDN_DEV_RELEASED: return "RELEASED";
      default: return "DRAINED";
    endcase
  endfunction

  `include "dma_host_mem.svh"
  `include "dma_prog_rec.svh"
  `include "dma_dlv_rec.svh"
  `include "dma_sb.svh"
  `include "dma_hs_chk.svh"
  `include "dma_axi_rd.svh"
  `include "dma_axi_wr.svh"
  `include "dma_buf_model.svh"
  `include "dma_nxt_model.svh"
  `include "dma_free_sink.svh"
  `include "dma_sgl_resp.svh"
  `include "dma_codec_model.svh"
  `include "dma_prog_src.svh"
  `include "dma_dlv_src.svh"
  `include "dma_ev_sink.svh"
  `include "dma_env.svh"
  `include "dma_rcmd.svh"
  `include "dma_test.svh"

endpackage
