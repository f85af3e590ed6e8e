// idn_sched_pkg: definitions local to the die scheduler (idn_sched and its submodules).
// Function: sizes of the per-die entry array, the entry states, the candidate operation
//   record a die engine offers to its channel arbiter, and the records of retry requests
//   and CUT events passed inside the scheduler.
// Latency, handshakes: none (definitions only).
package idn_sched_pkg;

  // In-flight tags per die beyond the queue: an operation on the die (up to two tags), its
  // cache follower or a read run while a program is suspended (up to two more).
  localparam int unsigned SCH_INFL = 4;
  localparam int unsigned SCH_ENT_W = 4;  // entry index, up to 16 entries per die
  // Cycles a data-ready program waits for its two-plane partner before it runs alone.
  localparam int unsigned SCH_MWAIT_W = 8;
  // Reads run per suspend before the suspended program or erase is resumed.
  localparam int unsigned SCH_SUSP_READS = 4;
  localparam int unsigned SCH_SRD_W = 3;
  // Reads a die issues while an operation of it that is no read (a program, an erase, a
  // die-wide operation) is ready and waiting, before the oldest such operation is its next
  // choice (dispatch rule 5); the count clears when such an operation is issued.
  localparam int unsigned SCH_RD_OVT = 8;
  localparam int unsigned SCH_OVT_W = 4;
  // Programs a die issues while an erase or die-wide operation of it is ready, or a read of
  // it holds slots and waits, before such an operation goes before its programs and no
  // program gets cache (dispatch rule 5); the count clears when an erase or die-wide
  // operation is issued, or a program while none such waits.
  localparam int unsigned SCH_PG_OVT = 4;
  localparam int unsigned SCH_PGO_W = 3;

  // Entry states. QUEUED: waiting (reads and programs without slots; other kinds ready once
  // their dependencies clear). RESV: reservation requested. FETCH: program slots held, host
  // data being fetched. READY: slots held (read) or data encoded (program). PRES: taken by
  // the operation builder, not yet accepted by the channel. ISSUED: accepted by the channel.
  // SUSP: program or erase suspended on the die. CUT: removed, its CUT event not yet sent.
  // CB_WAIT: a copyback's program entry whose chain is reserved (by the copyback's grant) and
  // is being filled by its read; it waits for the recovery engine's outcome, offers nothing.
  typedef enum logic [3:0] {
    ES_FREE   = 4'd0,
    ES_QUEUED = 4'd1,
    ES_RESV   = 4'd2,
    ES_FETCH  = 4'd3,
    ES_READY  = 4'd4,
    ES_PRES   = 4'd5,
    ES_ISSUED = 4'd6,
    ES_SUSP   = 4'd7,
    ES_CUT    = 4'd8,
    ES_CB_WAIT = 4'd9
  } sch_est_e;

  typedef struct packed {
    sch_est_e                        st;
    idn_pkg::idn_tag_t               tag;
    idn_pkg::idn_nop_e               kind;
    logic                            raw;
    logic [1:0]                      plane_mask;
    logic [idn_pkg::IDN_BLOCK_W-1:0] block;
    logic [idn_pkg::IDN_PAGE_W-1:0]  page;
    idn_pkg::idn_t_t                 t;
    logic [idn_pkg::IDN_SECT_W:0]    cnt;         // selected sectors
    logic                            paired;      // read reserved together with entry pair
    logic [SCH_ENT_W-1:0]            pair;
    idn_pkg::idn_slot_t              head;        // head of the reserved chain
    logic                            credited;    // its queue credit was returned
    logic                            intr;        // issued when its channel timed out
    logic                            data_done;   // DATA_DONE seen
    logic                            abrt;        // queued, aborted: a program is cut at its
                                                  // turn, any other kind in the next cycle
    // Copyback: cb marks both entries of the tag (the read entry on the source die, the
    // program entry on the destination die). The program entry names its read entry (source
    // die and entry index) and keeps, from the recovery engine's outcome, the pending fetch
    // flag and whether the read was ok (re-encode) or not (discard).
    logic                            cb;
    logic [idn_pkg::IDN_DIE_W-1:0]   sdie;
    logic [SCH_ENT_W-1:0]            sent;
    logic                            cbsd;        // read entry: its program entry is on its die
    logic                            cbf;         // copyback fetch pending (state FETCH)
    logic                            cbok;
  } sch_ent_t;

  // Suspend state of the program or erase on a die.
  typedef enum logic [1:0] {
    SS_NONE       = 2'd0,
    SS_SUSPENDING = 2'd1,  // SUSPEND accepted by the channel, SUSPENDED not yet seen
    SS_SUSPENDED  = 2'd2,
    SS_RESUMING   = 2'd3   // RESUME accepted by the channel, RESUMED not yet seen
  } sch_susp_e;

  // Die state registers of a die engine that its selection logic reads.
  typedef struct packed {
    logic                               in_reset;    // channel reset in progress
    logic                               cache_pend;  // the last operation had cache set
    logic                               cache_rd;    // ... and was a read (else a program)
    sch_susp_e                          susp;
    logic                               act_v;       // program or erase on the die
    logic                               act_ok;      // ... that may be suspended
    idn_pkg::idn_tag_t [1:0]            act_tag;
    logic [idn_pkg::IDN_SUSP_RUN_W-1:0] run;         // cycles run since issue or resume
    logic [3:0]                         nsusp;       // suspends of the active operation
    logic [SCH_SRD_W-1:0]               srd;         // reads run in this suspend
    logic [SCH_MWAIT_W-1:0]             mw;          // cycles waited for reads or a partner
    logic [SCH_OVT_W-1:0]               ovt;         // reads issued while a non-read was ready
    logic                               pe_turn;     // ... SCH_RD_OVT of them, one ready now
    logic [SCH_PGO_W-1:0]               pgo;         // programs issued while others waited
    logic                               pg_turn;     // ... SCH_PG_OVT of them, one waits now
    logic                               pres;        // a candidate is being built
    logic                               res_out;     // a reservation is outstanding
    logic                               res_rt;      // ... for the retry sequence
  } sch_dst_t;

  // Kind of operation a die engine offers.
  typedef enum logic [2:0] {
    CK_NORMAL  = 3'd0,  // entries of the queue
    CK_SUSPEND = 3'd1,
    CK_RESUME  = 3'd2,
    CK_RT_SETF = 3'd3,  // retry: set the read-retry feature
    CK_RT_READ = 3'd4,  // retry: re-read of the failed sectors
    CK_RT_DEF  = 3'd5   // retry: restore the default read level
  } sch_ck_e;

  // Candidate operation of one die. use_ram: sect_mask and the feature bytes come from the
  // command store (of tag[0], and of tag[1] too when merged); otherwise from this record.
  typedef struct packed {
    sch_ck_e                         ck;
    idn_pkg::idn_nop_e               kind;
    logic                            raw;
    logic                            cache;
    logic                            retry;
    logic [idn_pkg::IDN_RETRY_W-1:0] retry_idx;
    logic [1:0]                      plane_mask;
    logic [idn_pkg::IDN_BLOCK_W-1:0] block;
    logic [idn_pkg::IDN_PAGE_W-1:0]  page;
    idn_pkg::idn_t_t                 t;
    idn_pkg::idn_tag_t [1:0]         tag;
    idn_pkg::idn_slot_t              head;
    idn_pkg::idn_slot_t              head1;       // merged program: plane 1 chain
    logic                            use_ram;
    logic                            merged;      // two entries (two tags)
    logic [SCH_ENT_W-1:0]            ent0;
    logic [SCH_ENT_W-1:0]            ent1;
    idn_pkg::idn_smask_t             sect_mask;
    logic [7:0]                      feat_addr;
    logic [idn_pkg::IDN_FEAT_W-1:0]  feat_data;
  } sch_cand_t;

  // Retry request handed to a die engine, completed from the command store.
  typedef struct packed {
    idn_pkg::idn_retry_req_t         req;
    logic                            cb;          // a copyback: re-read on its own chain
    idn_pkg::idn_slot_t              head;        // ... whose head this is
    logic                            raw;
    logic [1:0]                      plane_mask;
    logic [idn_pkg::IDN_BLOCK_W-1:0] block;
    logic [idn_pkg::IDN_PAGE_W-1:0]  page;
    idn_pkg::idn_t_t                 t;
  } sch_rt_t;

  // Done request without restore, as the retry request port hands it to a die (it counts
  // these per die and keeps none of their fields).
  localparam idn_pkg::idn_retry_req_t SCH_RT_DONE = '{
      tag: '0,
      sect_mask: '0,
      retry_idx: '0,
      done: 1'b1,
      restore: 1'b0
  };

  // Pending copyback fetch offered by a die engine (its program entry in FETCH): the fetch
  // names the destination (this die, the entry's block, page and t) and the chain head; ok
  // selects the re-encode, otherwise the discard.
  typedef struct packed {
    idn_pkg::idn_tag_t               tag;
    idn_pkg::idn_slot_t              head;
    logic [idn_pkg::IDN_BLOCK_W-1:0] block;
    logic [idn_pkg::IDN_PAGE_W-1:0]  page;
    idn_pkg::idn_t_t                 t;
    logic                            ok;
  } sch_cbf_t;

  // CUT event offered by a die engine.
  typedef struct packed {
    idn_pkg::idn_tag_t tag;
    idn_pkg::idn_nop_e kind;
    logic [1:0]        plane_mask;
  } sch_cut_t;

  // An entry as stored, at the widths of the configuration: its tag below NUM_TAGS and the
  // sector count of a read or program at most a two-plane page (the front end rejects any
  // other command; only reads and programs use the count). The bits above are zero in every
  // entry, so they hold no state. The die engine stores its entries through this function
  // and its selection applies it to its inputs as well, so that synthesis drops the zero
  // bits and their compares and multiplexers in each (each is mapped as its own module).
  // The chain head keeps its full width: slot numbers are the buffer manager's. The source
  // die of a copyback's program entry is below the die count.
  function automatic sch_ent_t sch_ent_fit(idn_pkg::idn_cfg_t c, sch_ent_t e);
    sch_ent_t r;
    r = e;
    r.tag = e.tag & idn_pkg::idn_tag_t'((1 << $clog2(c.NUM_TAGS)) - 1);
    r.cnt = e.cnt &
        (idn_pkg::IDN_SECT_W + 1)'((1 << $clog2(c.PLANES * idn_pkg::idn_spp(c) + 1)) - 1);
    r.sdie = e.sdie & idn_pkg::IDN_DIE_W'((1 << $clog2(c.NUM_CH * c.DIES_PER_CH)) - 1);
    return r;
  endfunction

  // Operations that order against every other operation of their die. A copyback is
  // inserted as its read entry with its command's kind (the entry stores kind read), so the
  // kind of the command on the insert path needs no translation before the compares.
  function automatic logic sch_is_barrier(idn_pkg::idn_nop_e k);
    return !((k == idn_pkg::IDN_NOP_READ) || (k == idn_pkg::IDN_NOP_PROGRAM) ||
             (k == idn_pkg::IDN_NOP_ERASE) || (k == idn_pkg::IDN_NOP_COPYBACK));
  endfunction

  // Operations that a channel reset destroys (completed as reset-abort); others re-run.
  function automatic logic sch_is_destructive(idn_pkg::idn_nop_e k);
    return (k == idn_pkg::IDN_NOP_PROGRAM) || (k == idn_pkg::IDN_NOP_ERASE);
  endfunction

endpackage
