// idn_chan_pkg: definitions shared by the channel sequencer and the PHY adapter of a channel.
// Function: the sequencer's operation context, bus job request and result (with the plain
//   read start, short start and insertable job predicates), the read and program sector
//   descriptors passed to the PHY adapter, the sector area size (a constant-coefficient
//   multiply: shifts and adds) and the scrambler step matrices.
// Latency, handshakes: none (definitions only).
package idn_chan_pkg;

  import idn_pkg::*;

  localparam int unsigned CH_AREA_W = 12;  // bytes of one sector area (up to 4095)
  localparam int unsigned CH_COL_W = 16;  // column address, two address cycles
  typedef logic [CH_COL_W-1:0] idn_chan_col_t;
  localparam int unsigned CH_ROW_W = 24;  // row address, three address cycles
  localparam int unsigned CH_RES_W = 32;  // bytes returned to the sequencer (ID, features)
  // Cycles from an R/B# edge at the PHY to the synchronized level seen by the sequencer:
  // PHY input flop plus the two-flop synchronizer, with one cycle of margin.
  localparam int unsigned CH_RB_LAT = 4;

  // Bus jobs: one contiguous use of the channel bus for one die.
  typedef enum logic [1:0] {
    CH_JOB_START = 2'd0,  // command, address (and data-in) cycles that start an operation
    CH_JOB_POLL  = 2'd1,  // one status read (70h, or 78h with the plane's row address)
    CH_JOB_XFER  = 2'd2,  // data output after ready (reads, get features)
    CH_JOB_RESET = 2'd3   // channel reset: FFh to one die
  } idn_chan_job_e;

  // An operation as held by the sequencer: the scheduler's operation plus the fields
  // derived once at intake.
  typedef struct packed {
    idn_op_t                  op;
    logic [1:0][CH_ROW_W-1:0] row;   // row address per plane
    logic [CH_AREA_W-1:0]     area;  // sector area bytes A(t)
  } idn_chan_op_t;

  // Bus job request (die context -> bus engine).
  typedef struct packed {
    idn_chan_job_e         jk;
    logic [IDN_LDIE_W-1:0] ldie;
    logic                  use78;   // poll with read status enhanced (row of plane pp)
    logic                  pp;      // plane polled
    logic [1:0]            cut;     // planes whose tag was aborted (reads)
    logic                  c31;     // read start: last confirm is the cache read 31h
    logic                  c3f;     // start job of only the cache read end 3Fh
    logic                  nofast;  // data output: the first run gets a column change
    idn_chan_op_t          cop;
  } idn_chan_job_t;

  // A read start in its plain form: command and address cycles of a read that is not a
  // retry re-read and not the one-command cache read end (3Fh); the bus engine may insert
  // it into another die's data output. (A retry re-read has the same cycles: its read level
  // is set by the scheduler's own set features operation before it, which the recovery
  // engine sees; it is not inserted, so the die's exclusive retry sequence keeps its order
  // on the bus.)
  function automatic logic idn_chan_plain_rd_start(idn_chan_job_t j);
    return (j.jk == CH_JOB_START) && (j.cop.op.kind == IDN_NOP_READ) && !j.cop.op.retry && !j.c3f;
  endfunction

  // A short start: block erase, reset of one die, get or set features. Command and address
  // cycles (set features: one data-in cycle of its four parameter bytes), no walker, no
  // receive credit; the bus engine may insert it into another die's data output.
  function automatic logic idn_chan_short_start(idn_chan_job_t j);
    return (j.jk == CH_JOB_START) && !j.c3f &&
        ((j.cop.op.kind == IDN_NOP_ERASE) || (j.cop.op.kind == IDN_NOP_RESET) ||
         (j.cop.op.kind == IDN_NOP_GET_FEAT) || (j.cop.op.kind == IDN_NOP_SET_FEAT));
  endfunction

  // A job the bus engine may insert into another die's data output at a sector boundary:
  // a status poll (70h, or 78h with a plane's row; one status byte on the short return
  // path), a plain read start or a short start.
  function automatic logic idn_chan_ins_job(idn_chan_job_t j);
    return (j.jk == CH_JOB_POLL) || idn_chan_plain_rd_start(j) || idn_chan_short_start(j);
  endfunction

  // Bus job result (bus engine -> die context), one cycle.
  typedef struct packed {
    logic [IDN_LDIE_W-1:0] ldie;
    idn_chan_job_e         jk;
    logic [CH_RES_W-1:0]   bytes;      // returned bytes, first byte in [7:0]
    // Suspend start whose command was not sent: the die's synchronized R/B# was high in
    // the command step (the operation has finished; the suspend is dropped).
    logic                  susp_drop;
  } idn_chan_jres_t;

  // Read sector descriptor (sequencer -> PHY adapter receive path), one per sector whose
  // data output starts.
  typedef struct packed {
    idn_slot_t   slot;
    idn_tag_t    tag;
    idn_sect_t   sect;  // plane * SPP + sector index
    idn_t_t      t;
    idn_atag_t   atag;  // expected address tag
    logic [31:0] seed;  // scrambler seed of the sector area
    logic        scr;   // descramble (scrambler enabled, not raw)
    logic        raw;   // raw read: the decode job asks for no decoding
    // Drop descriptor: the sector's data output was discarded (plane cut by an abort); the
    // receive path gives its slot a dropped decode job (set by the bus engine).
    logic        drop;
  } idn_chan_rxd_t;

  // Sector walker output to the bus engine (reads): one per selected sector, in order.
  typedef struct packed {
    idn_chan_rxd_t       rxd;
    logic                plane;
    logic                plane_first;  // first selected sector of its plane
    logic                run_first;    // first sector of a contiguous run
    logic [CH_COL_W-1:0] col;          // column of the sector area
  } idn_chan_wd_t;

  // Program sector descriptor (sequencer -> PHY adapter transmit path), one per selected
  // sector of each plane (with the change write column entry disabled: one per position
  // from the first to the last selected sector, unselected positions as fills).
  typedef struct packed {
    logic                 fill;    // unselected position: FFh bytes, no buffer reads
    logic                 jump;    // first sector after a hole: change write column first
    logic [CH_COL_W-1:0]  col;     // column of the sector area (used with jump)
    idn_slot_t            slot;
    logic [31:0]          seed;
    logic                 scr;     // scramble (scrambler enabled, not raw)
    logic [CH_AREA_W-1:0] nbytes;  // bytes of the area
    logic                 last;    // last area of the plane's data-in burst
  } idn_chan_txd_t;

  // Step kinds of a bus job (command, address, data-in, data-out, waits).
  typedef enum logic [4:0] {
    ST_END,
    ST_SCAN,
    ST_CMD,
    ST_CONFIRM,
    ST_COL0,
    ST_COL1,
    ST_ROW0,
    ST_ROW1,
    ST_ROW2,
    ST_FADDR,
    ST_DIN_TX,
    ST_DIN_FEAT,
    ST_DOUT_SEQ,
    ST_RUNS,
    ST_PLANE,
    ST_PLANE_NW
  } idn_chan_step_e;

  typedef struct packed {
    idn_chan_step_e    st;
    idn_opt_e opt;
  } idn_chan_step_t;

  // Sector area bytes A(t) = S + 8 + ceil(m*t/8). m*t is a constant-coefficient multiply:
  // one shifted copy of t per set bit of m.
  function automatic logic [CH_AREA_W-1:0] idn_chan_area(idn_cfg_t c, idn_t_t t);
    logic [IDN_T_W+4:0] mt;
    mt = '0;
    for (int unsigned b = 0; b < 4; b++) begin
      if (c.GF_M[b]) begin
        mt = mt + ((IDN_T_W + 5)'(t) << b);
      end
    end
    return CH_AREA_W'(c.SECTOR_BYTES + IDN_META_BYTES) + CH_AREA_W'((mt + (IDN_T_W + 5)'(7)) >> 3);
  endfunction

  // Number of set bits of a 32-bit vector as a balanced adder tree (each level adds pairs).
  function automatic logic [5:0] idn_chan_popcnt32(logic [31:0] v);
    logic [31:0][5:0] lvl;
    for (int unsigned k = 0; k < 32; k++) begin
      lvl[k] = 6'(v[k]);
    end
    for (int unsigned n = 32; n > 1; n = n / 2) begin
      for (int unsigned k = 0; k < n / 2; k++) begin
        lvl[k] = lvl[2*k] + lvl[2*k+1];
      end
    end
    return lvl[0];
  endfunction

  // Scrambler: state after n steps of the Fibonacci LFSR as a constant matrix. Row i is
  // the set of present-state bits whose XOR is bit i of the state n steps later.
  typedef logic [31:0][31:0] idn_chan_scr_mat_t;

  function automatic idn_chan_scr_mat_t idn_chan_scr_pow(int unsigned n);
    idn_chan_scr_mat_t        dep;
    logic              [31:0] fb;
    for (int unsigned i = 0; i < 32; i++) begin
      dep[i] = 32'(1) << i;
    end
    for (int unsigned k = 0; k < n; k++) begin
      fb = dep[31] ^ dep[21] ^ dep[1] ^ dep[0];
      for (int unsigned i = 31; i > 0; i--) begin
        dep[i] = dep[i-1];
      end
      dep[0] = fb;
    end
    return dep;
  endfunction

  // Apply a step matrix to a state.
  function automatic logic [31:0] idn_chan_scr_apply(idn_chan_scr_mat_t m, logic [31:0] s);
    logic [31:0] r;
    for (int unsigned i = 0; i < 32; i++) begin
      r[i] = ^(m[i] & s);
    end
    return r;
  endfunction

endpackage
