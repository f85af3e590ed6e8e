// lane_buf_model: buffer manager model for one client port: a word array per slot,
//   random grant (back-pressure) on the request port, read data a fixed number of cycles
//   after the grant, in order. Records the cycle of the last read response per slot.
class lane_buf_model;
  localparam int unsigned DW = lane_tb_pkg::CFG.AXI_DW;
  typedef bit [DW-1:0] word_t;

  virtual lane_if vif;
  word_t          mem[int][int];  // slot, word
  int             rd_lat;  // cycles from grant to response
  int             grant_pct;  // grant probability in percent
  word_t          pipe_data                                                         [$];
  longint         pipe_due                                                          [$];
  longint         cycle;
  longint         last_rsp_cycle[int];  // slot -> cycle of its latest read response
  int             writes;

  function new(virtual lane_if vif, int rd_lat, int grant_pct);
    this.vif       = vif;
    this.rd_lat    = rd_lat;
    this.grant_pct = grant_pct;
    cycle          = 0;
    writes         = 0;
  endfunction

  function void put_bytes(int slot, const ref byte unsigned b[], input int nbytes, bit fill_rnd);
    int wb = DW / 8;
    int nw = idn_pkg::idn_slot_words(lane_tb_pkg::CFG);
    for (int w = 0; w < nw; w++) begin
      word_t v;
      for (int q = 0; q < wb; q++) begin
        int a = w * wb + q;
        v[8*q+:8] = (a < nbytes) ? b[a] : (fill_rnd ? 8'($urandom) : 8'h00);
      end
      mem[slot][w] = v;
    end
  endfunction

  function byte unsigned get_byte(int slot, int a);
    int wb = DW / 8;
    word_t v = mem[slot][a/wb];
    return v[8*(a%wb)+:8];
  endfunction

  // Runs at the falling edge: the grant for the next rising edge is drawn first; a request
  // valid now with that grant is taken at the next rising edge (cycle c), and its response
  // is driven so that the lane samples it at the rising edge of cycle c + rd_lat.
  task run();
    vif.buf_req_ready = 1'b0;
    vif.buf_rsp_valid = 1'b0;
    forever begin
      @(negedge vif.clk);
      cycle++;
      if (vif.buf_rsp_valid) vif.buf_rsp_valid = 1'b0;
      if (!vif.rst_n) begin
        pipe_data.delete();
        pipe_due.delete();
      end
      if (pipe_due.size() > 0 && pipe_due[0] == cycle) begin
        vif.buf_rsp_valid = 1'b1;
        vif.buf_rsp.rdata = pipe_data.pop_front();
        void'(pipe_due.pop_front());
      end
      vif.buf_req_ready = ($urandom_range(99) < grant_pct);
      if (vif.rst_n && vif.buf_req_valid && vif.buf_req_ready) begin
        if (vif.buf_req.we) begin
          mem[int'(vif.buf_req.slot)][int'(vif.buf_req.word)] = vif.buf_req.wdata;
          writes++;
        end else begin
          pipe_data.push_back(mem[int'(vif.buf_req.slot)][int'(vif.buf_req.word)]);
          pipe_due.push_back(cycle + longint'(rd_lat));
          last_rsp_cycle[int'(vif.buf_req.slot)] = cycle + longint'(rd_lat);
        end
      end
    end
  endtask
endclass
