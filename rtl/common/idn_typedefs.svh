// idn_typedefs.svh: structs whose widths depend on the configuration.
// Function: IDN_TYPEDEFS(C) declares, from a localparam idn_pkg::idn_cfg_t C, every
//   configuration-dependent struct type used at unit boundaries. A top level or a
//   testbench calls it once and passes the types down as type parameters; units never
//   call it. The field lists are part of the specification's interface chapter.
// Latency, handshakes: none (declarations only).
`ifndef IDN_TYPEDEFS_SVH
`define IDN_TYPEDEFS_SVH

`define IDN_TYPEDEFS(C) \
  /* AXI4 (host and core side of the bridge) */ \
  typedef struct packed { \
    logic [C.AXI_IDW-1:0]   id; \
    logic [C.AXI_AW-1:0]    addr; \
    logic [7:0]             len; \
    logic [2:0]             size; \
    logic [1:0]             burst; \
    logic [3:0]             cache; \
    logic [2:0]             prot; \
  } axi_ax_t; \
  typedef struct packed { \
    logic [C.AXI_DW-1:0]    data; \
    logic [C.AXI_DW/8-1:0]  strb; \
    logic                   last; \
  } axi_w_t; \
  typedef struct packed { \
    logic [C.AXI_IDW-1:0]   id; \
    logic [1:0]             resp; \
  } axi_b_t; \
  typedef struct packed { \
    logic [C.AXI_IDW-1:0]   id; \
    logic [C.AXI_DW-1:0]    data; \
    logic [1:0]             resp; \
    logic                   last; \
  } axi_r_t; \
  typedef struct packed { \
    axi_ax_t aw; \
    logic    aw_valid; \
    axi_w_t  w; \
    logic    w_valid; \
    logic    b_ready; \
    axi_ax_t ar; \
    logic    ar_valid; \
    logic    r_ready; \
  } axi_req_t; \
  typedef struct packed { \
    logic    aw_ready; \
    logic    w_ready; \
    axi_b_t  b; \
    logic    b_valid; \
    logic    ar_ready; \
    axi_r_t  r; \
    logic    r_valid; \
  } axi_rsp_t; \
  /* Memory clients of the AXI master (ring fetch, completion writer, DMA) */ \
  typedef struct packed { \
    logic [C.AXI_AW-1:0]            addr;   /* aligned to the bus width */ \
    logic [idn_pkg::IDN_MBEATS_W-1:0] beats; /* 1..4 KiB worth of beats */ \
    logic [idn_pkg::IDN_MCTX_W-1:0] ctx; \
  } mem_req_t; \
  typedef struct packed { \
    logic [C.AXI_DW-1:0]            data; \
    logic [idn_pkg::IDN_MCTX_W-1:0] ctx; \
    logic [idn_pkg::IDN_MBEATS_W-1:0] beat; /* beat index within the request */ \
    logic                           last;   /* last beat of the request */ \
    logic                           err;    /* SLVERR or DECERR on this beat */ \
  } mem_rdat_t; \
  typedef struct packed { \
    logic [C.AXI_DW-1:0]            data; \
    logic [C.AXI_DW/8-1:0]          strb; \
    logic                           last;   /* last beat of the request */ \
  } mem_wdat_t; \
  typedef struct packed { \
    logic [idn_pkg::IDN_MCTX_W-1:0] ctx; \
    logic                           err;    /* any SLVERR or DECERR in the request */ \
  } mem_wrsp_t; \
  /* Buffer client port: one word per request, full-word writes */ \
  typedef logic [C.AXI_DW-1:0] buf_word_t; \
  typedef struct packed { \
    logic                            we; \
    idn_pkg::idn_slot_t              slot; \
    logic [idn_pkg::IDN_BWORD_W-1:0] word; \
    buf_word_t                       wdata; \
  } buf_req_t; \
  typedef struct packed { \
    buf_word_t                       rdata; \
  } buf_rsp_t; \
  /* Codec */ \
  typedef logic [C.LANE_W-1:0] lane_blk_t; \
  typedef logic [C.GF_M-1:0]   gf_t; \
  typedef struct packed { \
    idn_pkg::idn_dec_ctx_t ctx; \
    gf_t [2*C.T_MAX-1:0]   syn;    /* syn[i] = S_(i+1) */ \
  } syn_job_t; \
  typedef struct packed { \
    idn_pkg::idn_dec_ctx_t ctx; \
    logic                  deg_over_t; /* locator degree above t: uncorrectable */ \
    logic [idn_pkg::IDN_T_W-1:0] deg; \
    gf_t [C.T_MAX:0]       loc;    /* reversed locator, loc[j] = coefficient of x^j */ \
  } loc_job_t; \
  typedef struct packed { \
    idn_pkg::idn_slot_t            slot; \
    logic [idn_pkg::IDN_EBLK_W-1:0] blk;  /* lane block index from the start of the area */ \
    lane_blk_t                     mask;  /* bit p-1 = first bit of the block in time */ \
  } err_blk_t; \
  /* NAND PHY interface of one channel */ \
  typedef struct packed { \
    logic [C.DIES_PER_CH-1:0]          ce_n; \
    logic                              cle; \
    logic                              ale; \
    logic [C.PHY_BEATS-1:0]            we; \
    logic [C.PHY_BEATS-1:0]            re; \
    logic                              dq_oe; \
    logic                              dqs_oe; \
    logic                              dqs_gate; \
    logic [C.PHY_BEATS-1:0][7:0]       dq; \
  } phy_req_t; \
  typedef struct packed { \
    logic [C.DIES_PER_CH-1:0]          rb_n; \
    logic [C.PHY_BEATS-1:0]            dq_valid; \
    logic [C.PHY_BEATS-1:0][7:0]       dq; \
  } phy_rsp_t;

`endif
