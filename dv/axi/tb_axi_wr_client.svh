// tb_axi_wr_client: write client driver and checker of the AXI master.
// Function: issues n_req write requests into fresh, never overlapping addresses of its own
//   region (random length, biased to cross 4 KiB boundaries), sends each request's beats
//   after its acceptance with random data, strobes and valid gaps, keeps the expected
//   memory image, and checks each response: a known context, one response per request,
//   err exactly when a beat lies on an error page. check_mem compares the model's memory
//   with the image at the end, and checks that no byte of the region was written with its
//   strobe low.
// Latency, handshakes: valid/ready driven after each rising edge, sampled at the edge.
class tb_axi_wr_client;
  typedef struct {
    logic [CFG.AXI_DW-1:0]   data;
    logic [CFG.AXI_DW/8-1:0] strb;
    logic                    last;
  } beat_t;

  // Client c writes only in [REGION0 + c * 2^REGION_LSB, REGION0 + (c + 1) * 2^REGION_LSB).
  localparam longint unsigned REGION0 = 64'h0080_0000_0000;
  localparam int unsigned REGION_LSB = 36;

  virtual tb_axi_if       vif;
  tb_axi_mem              mem;
  knobs_t                 k;
  int unsigned            c;
  int unsigned            mode;  // 0 random, 1 one beat, 2 whole pages
  int unsigned            n_req;
  int unsigned            n_acc;
  int unsigned            n_done;
  int unsigned            n_err;
  int unsigned            ref_nb;
  longint unsigned        next_addr;
  bit                     exp_err[int unsigned];
  logic             [7:0] img[longint unsigned];
  beat_t                  send_q                                       [$];
  bit                     req_act;
  bit                     dat_act;
  mem_req_t               cur;

  function new(virtual tb_axi_if vif, tb_axi_mem mem, knobs_t k, int unsigned c, int unsigned mode,
               int unsigned n_req);
    this.vif   = vif;
    this.mem   = mem;
    this.k     = k;
    this.c     = c;
    this.mode  = mode;
    this.n_req = n_req;
    next_addr  = REGION0 + (longint'(c) << REGION_LSB);
  endfunction

  function mem_req_t new_req();
    mem_req_t    r;
    int unsigned beats;
    if ($urandom_range(2) == 0) begin
      // Start a few beats before the next 4 KiB boundary.
      next_addr = ((next_addr + 4095) & ~64'hFFF) + 4096 - BPB * (1 + $urandom_range(7));
    end
    beats = (mode == 1) ? 1 : (mode == 2) ? BEATS_4K : 1 + $urandom_range(BEATS_4K - 1);
    if (mode == 2) next_addr = (next_addr + 4095) & ~64'hFFF;
    r       = '0;
    r.addr  = CFG.AXI_AW'(next_addr);
    r.beats = idn_pkg::IDN_MBEATS_W'(beats);
    r.ctx   = idn_pkg::IDN_MCTX_W'((c << 20) | n_acc);
    next_addr += longint'(beats) * BPB + BPB * $urandom_range(3);
    return r;
  endfunction

  // On acceptance: build the beats and the expected image and response.
  function void accepted(mem_req_t r);
    bit err;
    err = 0;
    for (int unsigned b = 0; b < r.beats; b++) begin
      beat_t           bt;
      longint unsigned a;
      a = longint'(r.addr) + longint'(b) * BPB;
      for (int unsigned i = 0; i < CFG.AXI_DW / 32; i++) bt.data[32*i+:32] = $urandom();
      bt.strb = ($urandom_range(3) == 0) ? (CFG.AXI_DW / 8)'({$urandom(), $urandom()}) : '1;
      if ((CFG.AXI_DW / 8) > 64) bt.strb = '1;
      bt.last = (b == r.beats - 1);
      if (err_page(a, k.err_en)) begin
        err = 1;
      end else begin
        for (int unsigned i = 0; i < BPB; i++) begin
          if (bt.strb[i]) img[a+i] = bt.data[8*i+:8];
        end
      end
      send_q.push_back(bt);
    end
    exp_err[r.ctx] = err;
    ref_nb += ref_bursts(r.addr, r.beats);
  endfunction

  function void check_mem();
    foreach (img[a]) begin
      if (!mem.mem.exists(a) || (mem.mem[a] != img[a])) begin
        mem.fail($sformatf("client %0d: memory byte %h differs from the written data", c, a));
      end
    end
    // A byte whose strobe was low is not written (AXI4 write strobes): in this client's
    // region the model holds no byte that the image does not.
    foreach (mem.mem[a]) begin
      if ((a >= REGION0) && (((a - REGION0) >> REGION_LSB) == longint'(c)) && !img.exists(a)) begin
        mem.fail($sformatf("client %0d: memory byte %h written without its strobe", c, a));
      end
    end
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        // Reset (also under traffic): everything in flight is forgotten; the memory model
        // drops its contents at the same time.
        req_act = 0;
        dat_act = 0;
        n_acc   = 0;
        n_done  = 0;
        ref_nb  = 0;
        img.delete();
        exp_err.delete();
        send_q.delete();
        vif.wr_req_valid[c] <= 1'b0;
        vif.wr_dat_valid[c] <= 1'b0;
        vif.wr_rsp_ready[c] <= 1'b0;
        continue;
      end
      if (vif.wr_req_valid[c] && vif.wr_req_ready[c]) begin
        accepted(vif.wr_req[c]);
        n_acc++;
        req_act = 0;
      end
      if (vif.wr_dat_valid[c] && vif.wr_dat_ready[c]) begin
        void'(send_q.pop_front());
        dat_act = 0;
      end
      if (vif.wr_rsp_valid[c] && vif.wr_rsp_ready[c]) begin
        int unsigned ctx;
        ctx = vif.wr_rsp[c].ctx;
        if (!exp_err.exists(ctx)) begin
          mem.fail($sformatf("client %0d: response for unknown ctx %h", c, ctx));
        end
        if (vif.wr_rsp[c].err != exp_err[ctx]) begin
          mem.fail(
              $sformatf(
              "client %0d ctx %h: err %0b expected %0b", c, ctx, vif.wr_rsp[c].err, exp_err[ctx]));
        end
        if (vif.wr_rsp[c].err) n_err++;
        exp_err.delete(ctx);
        n_done++;
      end
      if (!req_act && (n_acc < n_req) && ($urandom_range(3) != 0)) begin
        cur     = new_req();
        req_act = 1;
      end
      if (!dat_act && (send_q.size() > 0) && ($urandom_range(99) < k.cli_valid_pct)) begin
        dat_act = 1;
      end
      vif.wr_req[c]       <= cur;
      vif.wr_req_valid[c] <= req_act;
      if (dat_act) begin
        vif.wr_dat[c].data <= send_q[0].data;
        vif.wr_dat[c].strb <= send_q[0].strb;
        vif.wr_dat[c].last <= send_q[0].last;
      end
      vif.wr_dat_valid[c] <= dat_act;
      vif.wr_rsp_ready[c] <= ($urandom_range(99) < k.cli_ready_pct);
    end
  endtask
endclass
