// dma_buf_model: the buffer manager's DMA read and write ports with the slot words.
// Function: grants each port with random ready; a read returns the slot word BUF_RD_LAT
//   cycles after its grant, in order, with no back-pressure; a write stores the word
//   (buffer client port of the interface chapter). The test fills delivered slots through
//   fill(). Every request is reported to the scoreboard.
class dma_buf_model;
  typedef struct {
    buf_word_t       data;
    longint unsigned due;
  } rsp_t;

  virtual idn_dma_if      vif;
  dma_sb                  sb;
  dma_hs_chk #(buf_req_t) chk_r;
  dma_hs_chk #(buf_req_t) chk_w;
  int unsigned            rd_bp;
  int unsigned            wr_bp;
  buf_word_t              mem[int];
  rsp_t                   rsps     [$];
  int                     n_rd;

  function new(virtual idn_dma_if vif, dma_sb sb);
    this.vif = vif;
    this.sb  = sb;
    chk_r    = new(sb, "bufr_req");
    chk_w    = new(sb, "bufw_req");
  endfunction

  function void flush();
    rsps.delete();
    chk_r.reset();
    chk_w.reset();
  endfunction

  function void fill(int slot, buf_word_t img[$]);
    foreach (img[w]) mem[slot*SLOT_WORDS+w] = img[w];
  endfunction

  task run();
    forever begin
      bit rst, rv, rr, wv, wr;
      buf_req_t rq, wq;
      @(posedge vif.clk);
      rst = vif.rst_n;
      rv  = vif.bufr_req_valid;
      rr  = vif.bufr_req_ready;
      rq  = vif.bufr_req;
      wv  = vif.bufw_req_valid;
      wr  = vif.bufw_req_ready;
      wq  = vif.bufw_req;
      #1;
      if (!rst) begin
        flush();
      end else begin
        chk_r.step(rv, rr, rq, vif.cycle);
        chk_w.step(wv, wr, wq, vif.cycle);
        if (rv && rr) begin
          rsp_t r;
          int   a;
          sb.buf_read(rq);
          a = rq.slot * SLOT_WORDS + rq.word;
          r.data = mem.exists(a) ? mem[a] : buf_word_t'('x);
          r.due = vif.cycle + BUF_RD_LAT;
          if ((sb.fault == 4) && (++n_rd == 20)) r.data[7] = !r.data[7];
          rsps.push_back(r);
        end
        if (wv && wr) begin
          sb.buf_write(wq, vif.cycle);
          if (wq.word < SLOT_WORDS) mem[wq.slot*SLOT_WORDS+wq.word] = wq.wdata;
        end
      end
      @(negedge vif.clk);
      vif.bufr_req_ready = vif.rst_n && ($urandom_range(99) >= rd_bp);
      vif.bufw_req_ready = vif.rst_n && ($urandom_range(99) >= wr_bp);
      vif.bufw_rsp_valid = 1'b0;
      vif.bufw_rsp       = buf_rsp_t'('x);
      if ((rsps.size() != 0) && (rsps[0].due == vif.cycle)) begin
        vif.bufr_rsp_valid = 1'b1;
        vif.bufr_rsp.rdata = rsps[0].data;
        void'(rsps.pop_front());
      end else begin
        vif.bufr_rsp_valid = 1'b0;
        vif.bufr_rsp       = buf_rsp_t'('x);
      end
    end
  endtask
endclass
