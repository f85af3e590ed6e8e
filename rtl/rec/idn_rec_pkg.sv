// idn_rec_pkg: local types of the recovery engine.
// Function: the per-tag state word kept in the engine's RAM and the input kinds of its
//   two-stage pipeline (idn_rec chooses the input, idn_rec_upd computes the new word).
// Latency, handshakes: none (types only).
package idn_rec_pkg;
  import idn_pkg::*;

  localparam int unsigned REC_CNT_W = IDN_SECT_W + 2;  // deliveries sent or acknowledged
  localparam int unsigned REC_REL_W = 3;  // releases sent and not yet answered

  typedef struct packed {
    logic                   valid;
    idn_nop_e               kind;
    logic                   raw;
    idn_t_t                 t;
    logic [IDN_DIE_W-1:0]   die;
    idn_smask_t             pend;      // sectors of the current attempt not yet resolved
    idn_smask_t             fail;      // failed in the current attempt
    idn_smask_t             erased;
    logic [REC_CNT_W-1:0]   nsent;     // deliveries sent
    logic [REC_CNT_W-1:0]   nack;      // deliveries acknowledged (DELIVERED)
    logic [IDN_CTOT_W-1:0]  ctot;
    logic [IDN_CBITS_W-1:0] cmax;
    logic [IDN_RETRY_W-1:0] retries;   // retry requests sent: the current attempt number
    idn_retry_pol_t         pol;
    logic                   data_out;  // data of the current attempt is out of the die
    logic                   in_rt;     // retry sequence started (a done request is owed)
    logic                   rt_def;    // done request sent: waiting for the restore's end
    logic                   lvl_set;   // a set features of the sequence completed
    logic                   axi_err;
    logic                   drained;   // DRAINED of a program's failed fetch
    logic                   cut;       // CUT seen (a program whose fetch failed)
    logic                   aborted;
    logic                   on_die;    // the program or erase (a copyback: its program)
                                       // reached the die: its DATA_DONE (last confirm
                                       // issued) or SUSPENDED came
    logic                   rel_need;  // stopped: a release must still be sent to the DMA
    logic [REC_REL_W-1:0]   rel_out;   // releases sent, RELEASED not yet seen
    logic                   fin;       // outcome decided, waiting for acknowledgements
    logic                   tmo;       // read timed out after its data output began: TIMEOUT
                                       // decided, waiting for the attempt's sector results
    idn_status_e            status;
    idn_smask_t             result;
    // XOR: an accumulate (a read or program with XOR control: byte 15 of its descriptor,
    // the command's feat_addr), its context and whether its words are ended (a read's
    // final sector's delivery, xlast, was sent; a program's PROG_READY or DRAINED came)
    logic                   xacc;
    logic [IDN_XCTX_W-1:0]  xctx;
    logic                   xdone;
    // Copyback (kind IDN_NOP_COPYBACK). The read half uses the read fields above, fin being
    // its outcome decided; the program half is below. smask: the selected sectors, which
    // every attempt re-reads on the copyback's one chain.
    idn_smask_t             smask;
    logic [IDN_DIE_W-1:0]   dst_die;   // destination die (error log of its timeout)
    logic                   cb_sent;   // outcome pushed to the scheduler (cb_o)
    logic                   cb_nochn;  // read entry cut while queued: no chain, no outcome
    logic                   cb_dma;    // DMA answer to the fetch: PROG_READY or DRAINED
    logic                   pg_end;    // program entry ended: OP_DONE, TIMEOUT or CUT
    idn_status_e            pg_st;     // the program's status (OK, PROG_FAIL, TIMEOUT, CUT)
    logic [1:0]             pg_fail;   // failing planes of a PROG_FAIL
  } rec_st_t;

  typedef enum logic [2:0] {
    REC_OP_NONE  = 3'd0,
    REC_OP_CMD   = 3'd1,
    REC_OP_ABORT = 3'd2,
    REC_OP_EV    = 3'd3,
    REC_OP_DMA   = 3'd4,
    REC_OP_SEC   = 3'd5
  } rec_op_e;

endpackage
