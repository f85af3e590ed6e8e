// idn_cov: functional coverage of the test plan's cover points that are visible at the top
// level: operation kinds, t, errors per sector, planes, rings, status codes, retry depth,
// abort points, AXI responses per direction and completion ring wraps. The buffer quota
// cover point is not visible at the block's ports and is left to the buffer bench.
// With Verilator the results are read from the coverage data file, not get_coverage().
class idn_cov;
  // Scenario events that the top-level tests reach on purpose (sampled by the tests).
  typedef enum int {
    EV_MERGE_READ,       // two single-plane reads merged into one two-plane operation
    EV_MERGE_PROG,       // two single-plane programs merged
    EV_CACHE_READ,       // cache read chain on a die
    EV_CACHE_PROG,       // cache program chain on a die
    EV_CACHE_PROG_FAIL,  // status failure in the middle of a cache program chain
    EV_SUSP_PROG,        // program suspended for a read
    EV_SUSP_ERASE,       // erase suspended for a read
    EV_SUSP_LIMIT,       // suspend limit reached
    EV_TMO_SUSP_SAME,    // die timeout and suspend in the same cycle
    EV_TMO_SUSP_BEFORE,  // suspend before the timeout
    EV_TMO_CH_RESET,     // die timeout and channel reset
    EV_MISCORR_CAUGHT,   // t+1 miscorrection caught by the CRC or the address tag
    EV_SLVERR_RETRY,     // SLVERR on a retry attempt's delivery
    EV_COAL_COUNT,       // completion interrupt by count
    EV_COAL_TIMEOUT,     // completion interrupt by timeout
    EV_TAG_REUSE,        // tag resubmitted right after its completion
    EV_ALL_DIES_BUSY     // every die busy at once
  } ev_e;
  ev_e ev;

  // One named bin per event (an enum coverpoint without bins would get automatic bins over
  // the whole int range).
  covergroup cg_event;
    cp_ev: coverpoint ev {
      bins merge_read = {EV_MERGE_READ};
      bins merge_prog = {EV_MERGE_PROG};
      bins cache_read = {EV_CACHE_READ};
      bins cache_prog = {EV_CACHE_PROG};
      bins cache_prog_fail = {EV_CACHE_PROG_FAIL};
      bins susp_prog = {EV_SUSP_PROG};
      bins susp_erase = {EV_SUSP_ERASE};
      bins susp_limit = {EV_SUSP_LIMIT};
      bins tmo_susp_same = {EV_TMO_SUSP_SAME};
      bins tmo_susp_before = {EV_TMO_SUSP_BEFORE};
      bins tmo_ch_reset = {EV_TMO_CH_RESET};
      bins miscorr_caught = {EV_MISCORR_CAUGHT};
      bins slverr_retry = {EV_SLVERR_RETRY};
      bins coal_count = {EV_COAL_COUNT};
      bins coal_timeout = {EV_COAL_TIMEOUT};
      bins tag_reuse = {EV_TAG_REUSE};
      bins all_dies_busy = {EV_ALL_DIES_BUSY};
    }
  endgroup

  idn_opc_e    opc;
  int unsigned t;
  int unsigned nerr;
  int unsigned planes;
  int unsigned ring;
  int unsigned status;
  int unsigned retry_depth;  // 0 none, 1 one attempt, 2 more, 3 exhausted
  int unsigned abort_pt;  // 0 queued, 1 data out, 2 codec, 3 delivery
  int unsigned axi_dir;  // 0 read, 1 write
  int unsigned axi_resp;
  int unsigned wraps;

  covergroup cg_cmd;
    cp_opc: coverpoint opc {
      bins read = {IDN_OPC_READ};
      bins prog = {IDN_OPC_PROGRAM};
      bins erase = {IDN_OPC_ERASE};
      bins reset = {IDN_OPC_RESET};
      bins read_id = {IDN_OPC_READ_ID};
      bins read_status = {IDN_OPC_READ_STATUS};
      bins set_feat = {IDN_OPC_SET_FEAT};
      bins get_feat = {IDN_OPC_GET_FEAT};
      bins raw_read = {IDN_OPC_RAW_READ};
      bins raw_prog = {IDN_OPC_RAW_PROGRAM};
    }
    cp_planes: coverpoint planes {bins one = {1}; bins two = {2};}
    cp_ring: coverpoint ring {bins r[] = {[0 : 3]};}
    cp_status: coverpoint status {bins s[] = {[0 : 8]};}
  endgroup

  covergroup cg_ecc;
    cp_t: coverpoint t {
      bins t4 = {4};
      bins t8 = {8};
      bins t17 = {17};
      bins t40 = {40};
      bins t72 = {72};
      bins other = default;
    }
  endgroup

  covergroup cg_sect;
    cp_nerr: coverpoint nerr {
      bins zero = {0};
      bins one = {1};
      bins half = {1000};
      bins t_errs = {1001};
      bins t_plus1 = {1002};
      bins other = default;
    }
  endgroup

  covergroup cg_retry;
    cp_depth: coverpoint retry_depth {
      bins none = {0}; bins one = {1}; bins more = {2}; bins exhausted = {3};
    }
  endgroup

  covergroup cg_abort;
    cp_pt: coverpoint abort_pt {
      bins queued = {0}; bins data_out = {1}; bins codec = {2}; bins delivery = {3};
    }
  endgroup

  covergroup cg_axi;
    cp_dir: coverpoint axi_dir {bins rd = {0}; bins wr = {1};}
    cp_resp: coverpoint axi_resp {bins okay = {0}; bins slverr = {2}; bins decerr = {3};}
    x_dir_resp: cross cp_dir, cp_resp;
  endgroup

  covergroup cg_wrap;
    cp_wrap: coverpoint ring {bins r[] = {[0 : 3]};}
  endgroup

  function new();
    cg_cmd   = new();
    cg_ecc   = new();
    cg_sect  = new();
    cg_retry = new();
    cg_abort = new();
    cg_axi   = new();
    cg_wrap  = new();
    cg_event = new();
  endfunction

  function void sample_event(ev_e e);
    ev = e;
    cg_event.sample();
  endfunction

  function void sample_cpl(idn_cmd c, int unsigned st, int unsigned retries);
    opc    = c.opc;
    planes = $countones(c.plane_mask[1:0]);
    ring   = c.ring;
    status = st;
    cg_cmd.sample();
    if (c.opc inside {IDN_OPC_READ, IDN_OPC_PROGRAM}) begin
      t = c.t;
      cg_ecc.sample();
    end
    if (c.opc == IDN_OPC_READ) begin
      for (int b = 0; b < 32; b++) begin
        if (!c.sect_mask[b]) continue;
        nerr = c.inj_err[b];
        // Relative bins: t/2, t, t+1 are mapped to marker values
        if (c.t > 2 && nerr == c.t / 2) nerr = 1000;
        else if (nerr == c.t) nerr = 1001;
        else if (nerr == c.t + 1) nerr = 1002;
        cg_sect.sample();
      end
      if (c.retry_ctl[7]) begin
        retry_depth = (st == IDN_ST_UNCORR) ? 3 : (retries > 1 ? 2 : retries);
        cg_retry.sample();
      end
    end
  endfunction

  function void sample_abort(int unsigned pt);
    abort_pt = pt;
    cg_abort.sample();
  endfunction

  function void sample_axi(bit wr, logic [1:0] resp);
    axi_dir  = wr;
    axi_resp = resp;
    cg_axi.sample();
  endfunction

  function void sample_wrap(int unsigned r);
    ring = r;
    wraps++;
    cg_wrap.sample();
  endfunction
endclass
