// tb_axi_rd_client: read client driver and checker of the AXI master.
// Function: issues n_req read requests into its own address region (random start and
//   length, biased to 4 KiB boundaries; MODE_SMALL one beat; MODE_LONG whole pages),
//   takes data with random ready and checks every beat against the memory model's
//   contents: the context, each beat index once, beats in order within each reference
//   burst (bursts of one request may answer in any order), last on the request's final
//   beat delivered, the data, and err for beats on error pages. Sums the reference burst
//   count of its requests.
// Latency, handshakes: valid/ready driven after each rising edge, sampled at the edge.
class tb_axi_rd_client;
  typedef enum int {
    MODE_RANDOM,
    MODE_SMALL,
    MODE_LONG
  } mode_e;
  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     n_got;
    bit              got[];
    bit              start[];  // beat starts a reference burst
  } exp_t;

  virtual tb_axi_if vif;
  tb_axi_mem        mem;
  knobs_t           k;
  int unsigned      c;
  mode_e            mode;
  int unsigned      n_req;
  int unsigned      n_acc;
  int unsigned      n_done;
  int unsigned      n_beats;
  int unsigned      n_err_beats;
  int unsigned      ref_nb;
  longint unsigned  base;
  exp_t             exp[int unsigned];
  bit               req_act;
  mem_req_t         cur;
  bit               prev_stall;
  mem_rdat_t        prev_dat;

  function new(virtual tb_axi_if vif, tb_axi_mem mem, knobs_t k, int unsigned c, mode_e mode,
               int unsigned n_req);
    this.vif   = vif;
    this.mem   = mem;
    this.k     = k;
    this.c     = c;
    this.mode  = mode;
    this.n_req = n_req;
    base       = 64'h0000_1000_0000 * (c + 1);
  endfunction

  function mem_req_t new_req();
    mem_req_t        r;
    longint unsigned page;
    int unsigned     off;
    int unsigned     beats;
    page = base + 64'h1000 * $urandom_range(4095);
    case (mode)
      MODE_SMALL: begin
        beats = 1;
        off   = BPB * $urandom_range(BEATS_4K - 1);
      end
      MODE_LONG: begin
        beats = BEATS_4K;
        off   = 0;
      end
      default: begin
        beats = 1 + $urandom_range(BEATS_4K - 1);
        if ($urandom_range(3) == 0) begin
          off = 4096 - BPB * (1 + $urandom_range(7));
        end else begin
          off = BPB * $urandom_range(BEATS_4K - 1);
        end
      end
    endcase
    r       = '0;
    r.addr  = CFG.AXI_AW'(page + off);
    r.beats = idn_pkg::IDN_MBEATS_W'(beats);
    r.ctx   = idn_pkg::IDN_MCTX_W'((c << 20) | n_acc);
    return r;
  endfunction

  function void check_beat(mem_rdat_t d);
    longint unsigned a;
    int unsigned     ctx;
    int unsigned     bi;
    ctx = d.ctx;
    bi  = d.beat;
    if (!exp.exists(ctx)) mem.fail($sformatf("client %0d: data for unknown ctx %h", c, ctx));
    if (bi >= exp[ctx].beats || exp[ctx].got[bi]) begin
      mem.fail($sformatf("client %0d ctx %h: beat %0d out of range or repeated", c, ctx, bi));
    end
    if (!exp[ctx].start[bi] && !exp[ctx].got[bi-1]) begin
      mem.fail($sformatf(
               "client %0d ctx %h: beat %0d before beat %0d of its burst", c, ctx, bi, bi - 1));
    end
    a = exp[ctx].addr + longint'(bi) * BPB;
    if (d.err != err_page(a, k.err_en)) begin
      mem.fail($sformatf("client %0d ctx %h beat %0d: err %0b", c, ctx, bi, d.err));
    end
    if (!d.err && (d.data != mem.read_beat(a))) begin
      mem.fail($sformatf("client %0d ctx %h beat %0d: data mismatch", c, ctx, bi));
    end
    exp[ctx].got[bi] = 1;
    exp[ctx].n_got++;
    if (d.last != (exp[ctx].n_got == exp[ctx].beats)) begin
      mem.fail($sformatf("client %0d ctx %h beat %0d: last %0b", c, ctx, bi, d.last));
    end
    n_beats++;
    if (d.err) n_err_beats++;
    if (d.last) begin
      exp.delete(ctx);
      n_done++;
    end
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        // Reset (also under traffic): everything in flight is forgotten.
        req_act    = 0;
        prev_stall = 0;
        n_acc      = 0;
        n_done     = 0;
        ref_nb     = 0;
        exp.delete();
        vif.rd_req_valid[c] <= 1'b0;
        vif.rd_dat_ready[c] <= 1'b0;
        continue;
      end
      if (vif.rd_req_valid[c] && vif.rd_req_ready[c]) begin
        exp_t            e;
        longint unsigned a;
        int unsigned     left;
        int unsigned     b;
        e.addr = vif.rd_req[c].addr;
        e.beats = vif.rd_req[c].beats;
        e.n_got = 0;
        e.got = new[e.beats];
        e.start = new[e.beats];
        // Reference burst starts: cut at 4 KiB boundaries and after 256 beats.
        a = e.addr;
        b = 0;
        left = e.beats;
        while (left > 0) begin
          int unsigned n;
          n = (4096 - int'(a % 4096)) / BPB;
          if (n > left) n = left;
          if (n > 256) n = 256;
          e.start[b] = 1;
          b += n;
          a += longint'(n) * BPB;
          left -= n;
        end
        exp[vif.rd_req[c].ctx] = e;
        ref_nb += ref_bursts(e.addr, e.beats);
        n_acc++;
        req_act = 0;
      end
      if (prev_stall && (!vif.rd_dat_valid[c] || (vif.rd_dat[c] != prev_dat))) begin
        mem.fail($sformatf("client %0d: read data changed while stalled", c));
      end
      if (vif.rd_dat_valid[c] && vif.rd_dat_ready[c]) check_beat(vif.rd_dat[c]);
      prev_stall = vif.rd_dat_valid[c] && !vif.rd_dat_ready[c];
      prev_dat   = vif.rd_dat[c];
      if (!req_act && (n_acc < n_req) && ($urandom_range(3) != 0)) begin
        cur     = new_req();
        req_act = 1;
      end
      vif.rd_req[c]       <= cur;
      vif.rd_req_valid[c] <= req_act;
      vif.rd_dat_ready[c] <= ($urandom_range(99) < k.cli_ready_pct);
    end
  endtask
endclass
