// xprog_tb_pkg: types, sizes and classes of the XOR program-side cluster bench.
// Function: declares the configuration-dependent types from the IDN_CFG define, the sizes the
//   bench derives from the specification (sector words, context words, the stream-0 FIFO of
//   eight sectors, dense sector indices), the host and context data functions, and includes
//   the bench classes: program record, scoreboard, the models of the units around the
//   cluster, the environment and the tests.
// Latency, handshakes: none.
`include "idn_typedefs.svh"

package xprog_tb_pkg;

  import idn_pkg::*;

  localparam idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

  localparam int unsigned WB = CFG.AXI_DW / 8;  // bytes per buffer word and AXI beat
  localparam int unsigned SB = CFG.SECTOR_BYTES;
  localparam int unsigned SPP = idn_spp(CFG);
  localparam int unsigned DATA_WORDS = SB / WB;  // words per sector (S / WB)
  localparam int unsigned CTX_SECTS = 2 * SPP;  // sectors per context (two-plane page)
  localparam int unsigned CW = CTX_SECTS * DATA_WORDS;  // words per context
  localparam int unsigned NCTX = idn_xor_ctxs(CFG);
  localparam int unsigned UNIT = IDN_SEG_UNIT;
  localparam int unsigned NTAGS = CFG.NUM_TAGS;
  localparam int unsigned NSLOTS = CFG.BUF_SECTORS;
  // DMA entry counts (DMA chapter, Entry counts) and the stream-0 FIFO (Program fetch, XOR
  // stream 0 and the parity fill: eight sectors, min(8, NSEC)).
  localparam int unsigned NSEC = (CFG.AXI_MAX_RD < NSLOTS / 2) ? CFG.AXI_MAX_RD : NSLOTS / 2;
  localparam int unsigned XSECTS = (NSEC < 8) ? NSEC : 8;
  localparam int unsigned NPROG = 4;
  localparam int unsigned MAX_RD_OUT = CFG.AXI_MAX_RD;
  localparam int unsigned RDSEL_DEPTH = 4;  // context reads taken and not yet read out
  localparam int unsigned NXT_LAT = 2;  // next-slot response after the grant
  localparam int unsigned SGL_LAT = 2;  // scatter-list response after the request
  // Cycles by which a decision already under way may trail an abort or an error mark: a
  // request presented before it stays valid until taken (valid/ready rule).
  localparam int unsigned SLACK = 3;
  localparam int unsigned MAX_ERRORS = 10;

  typedef enum int {
    K_PLAIN,  // no XOR control
    K_ACC,    // accumulating program (xop 1): stream 0
    K_PAR     // parity program (xop 2): slots filled from the context
  } kind_e;

  // Abort phases of a program (directed test): none, before its fetch is presented (its tag
  // stopped), in the cycle its fetch is accepted, in the cycle its first AXI read (parity:
  // its context read) is taken, after some of its words are in its slots, after its last word.
  typedef enum int {
    A_NONE,
    A_BEFORE,
    A_ACCEPT,
    A_TAKE,
    A_MID,
    A_LAST
  } abort_e;

  function automatic string kind_name(kind_e k);
    case (k)
      K_ACC:   return "accumulating";
      K_PAR:   return "parity";
      default: return "plain";
    endcase
  endfunction

  function automatic string abort_name(abort_e a);
    case (a)
      A_BEFORE: return "before the fetch";
      A_ACCEPT: return "in the fetch's acceptance cycle";
      A_TAKE: return "in the cycle its read is taken";
      A_MID: return "mid-transfer";
      A_LAST: return "after its last word";
      default: return "none";
    endcase
  endfunction

  function automatic int unsigned dense_of_bit(int unsigned b);
    return (b / IDN_SPP_MAX) * SPP + (b % IDN_SPP_MAX);
  endfunction

  function automatic int unsigned hash32(longint unsigned x);
    longint unsigned h;
    h = x * 64'h9E37_79B9_7F4A_7C15 + 64'h632B_E59B_D9B4_E019;
    h = h ^ (h >> 29);
    h = h * 64'hBF58_476D_1CE4_E5B9;
    h = h ^ (h >> 32);
    return h[31:0];
  endfunction

  // Host memory: the word at a bus-aligned address is a function of the address.
  function automatic buf_word_t host_word(longint unsigned a);
    buf_word_t w;
    for (int i = 0; i < CFG.AXI_DW / 32; i++) w[i*32+:32] = hash32((a << 5) + i);
    return w;
  endfunction

  // Context word k of read-out number sid (each read-out of the engine model sends its own
  // image, so a fill's words name the read-out they came from).
  function automatic buf_word_t ctx_word(int unsigned sid, int unsigned k);
    buf_word_t w;
    for (int i = 0; i < CFG.AXI_DW / 32; i++) begin
      w[i*32+:32] = hash32(64'h5A5A_0000_0000_0000 + (longint'(sid) << 24) + (k << 5) + i);
    end
    return w;
  endfunction

  `include "xprog_prog_rec.svh"
  `include "xprog_sweep.svh"
  `include "xprog_sb.svh"
  `include "xprog_axi_rd.svh"
  `include "xprog_buf_model.svh"
  `include "xprog_codec_model.svh"
  `include "xprog_fe_model.svh"
  `include "xprog_sched_model.svh"
  `include "xprog_eng_model.svh"
  `include "xprog_rdo_model.svh"
  `include "xprog_env.svh"
  `include "xprog_test.svh"

endpackage
