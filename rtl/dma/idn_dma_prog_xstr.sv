// idn_dma_prog_xstr: XOR stream 0 of the DMA program path (fetched words into the context).
// Function: every word of an accumulating program (xop 1) written into its slot is copied,
//   one cycle later, into a FIFO of XSECTS sectors of words towards the XOR engine. A sector
//   reserves its words before its first AXI read is issued (x_take_i; x_room_o: a sector
//   free); words of pieces not issued return at once (x_ret_i), so a started sector never
//   waits on the engine. The reservation is held over the AXI read latency: the FIFO holds
//   eight sectors (NSEC if fewer). The program's final word carries last when the program
//   is not in error (words counted per entry against sectors times words). A program that
//   ends in error without it (AXI error, abort) is held from retiring (hold_o) until its
//   context is poisoned (xpoison_o) and a zero word with last is in the FIFO: the count
//   falls only after every word of the accumulate is in the context RAM.
// Latency: slot write to FIFO push 1 cycle; FIFO to engine 1 to 3 cycles.
// Handshakes: land_fire_i and the credit inputs are pulses; xsw and xpoison valid/ready
//   (the poison's ready is the cycle free of a delivery poison).
module idn_dma_prog_xstr #(
    parameter  idn_pkg::idn_cfg_t CFG    = idn_pkg::IDN_CFG_DATACENTER,
    parameter  int unsigned       NPROG  = 4,
    parameter  int unsigned       XSECTS = 8,
    localparam int unsigned       PW     = $clog2(NPROG),
    localparam int unsigned       WW     = idn_pkg::IDN_BWORD_W,
    localparam int unsigned       CNT_W  = idn_pkg::IDN_SECT_W + 1
) (
    input logic clk_i,
    input logic rst_ni,
    // Program entries
    input logic take_i,  // entry take_idx_i taken
    input logic [PW-1:0] take_idx_i,
    input logic [NPROG-1:0] p_xacc_i,  // accumulating (xop 1)
    input idn_pkg::idn_xor_ctl_t [NPROG-1:0] p_xctl_i,
    input logic [NPROG-1:0] p_err_i,
    input logic [NPROG-1:0][CNT_W-1:0] p_total_i,  // sectors
    input logic [NPROG-1:0] end_req_i,  // wants to retire in error
    output logic [NPROG-1:0] hold_o,  // not yet: stream not ended
    // Credits from the issuer
    input logic x_take_i,
    input logic x_ret_i,
    input logic [WW-1:0] x_ret_n_i,
    output logic x_room_o,
    // Words written into slots
    input logic land_fire_i,
    input logic [PW-1:0] land_prog_i,
    input idn_pkg::idn_sect_t land_sect_i,
    input logic [WW-1:0] land_word_i,
    input logic land_err_i,
    input logic [CFG.AXI_DW-1:0] land_data_i,
    // To the XOR engine: stream 0 and poison
    output idn_pkg::idn_xor_sw_t xsw_o,
    output logic [CFG.AXI_DW-1:0] xsw_data_o,
    output logic xsw_valid_o,
    input logic xsw_ready_i,
    output idn_pkg::idn_xor_poison_t xpoison_o,
    output logic xpoison_valid_o,
    input logic xpoison_ready_i
);

  import idn_pkg::*;

  localparam int unsigned XW = idn_data_words(CFG);  // words per sector
  localparam int unsigned XW_LOG = $clog2(XW);
  localparam int unsigned XDEPTH = XSECTS * XW;
  localparam int unsigned XC_W = $clog2(XDEPTH + 1);
  localparam int unsigned PWC_W = CNT_W + XW_LOG;  // words of a program

  typedef logic [PW-1:0] pidx_t;
  typedef logic [PWC_W-1:0] pwc_t;

  if ((1 << XW_LOG) != XW) begin : g_xw_check
    $fatal(1, "idn_dma_prog_xstr: words per sector not a power of two");
  end
  if (XSECTS < 2) begin : g_xsects_check
    $fatal(1, "idn_dma_prog_xstr: at least two sectors of stream words");
  end

  typedef struct packed {
    idn_xor_sw_t           sw;
    logic [CFG.AXI_DW-1:0] data;
  } xword_t;

  // ---------------------------------------------------------------------------------------
  // Per-program word counts and the end of the accumulate
  // ---------------------------------------------------------------------------------------
  pwc_t [NPROG-1:0] cnt_q;  // words pushed
  logic [NPROG-1:0] last_q;  // the accumulate's last word is pushed
  logic [NPROG-1:0] pois_q;  // the context of a failed accumulate is poisoned
  logic             land_acc;
  logic             land_last;
  pwc_t             land_total;

  assign land_acc = land_fire_i && p_xacc_i[land_prog_i];
  assign land_total = pwc_t'(p_total_i[land_prog_i]) << XW_LOG;
  assign land_last  = !p_err_i[land_prog_i] && !land_err_i &&
                      (cnt_q[land_prog_i] == (land_total - pwc_t'(1)));

  // A failed accumulate to end: lowest entry first.
  logic  [NPROG-1:0] end_cand;
  pidx_t             end_idx;
  logic              end_none;
  logic              term_pend;
  logic              term_push;
  logic              pois_fire;
  logic  [ XC_W-1:0] xcred_q;

  always_comb begin
    for (int p = 0; p < NPROG; p++) begin
      hold_o[p]   = p_xacc_i[p] && !last_q[p];
      end_cand[p] = end_req_i[p] && hold_o[p];
    end
  end

  idn_lzc #(
      .WIDTH(NPROG)
  ) u_end_pick (
      .in_i   (end_cand),
      .cnt_o  (end_idx),
      .empty_o(end_none)
  );

  // The entry being ended is held in a register until its word is pushed. The poison goes
  // first; the zero word with last follows in a later cycle without a landing word of an
  // accumulate (new sectors of accumulates are held meanwhile, so such a cycle comes within
  // the words already reserved).
  logic  cur_v_q;
  pidx_t cur_q;

  assign term_pend = cur_v_q || !end_none;
  assign xpoison_valid_o = cur_v_q && !pois_q[cur_q];
  assign xpoison_o.ctx = p_xctl_i[cur_q].ctx;
  assign xpoison_o.cancel = 1'b0;
  assign xpoison_o.done = 1'b0;
  assign xpoison_o.clean = 1'b0;
  assign pois_fire = xpoison_valid_o && xpoison_ready_i;
  assign term_push = cur_v_q && pois_q[cur_q] && !land_acc && (xcred_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_v_q <= 1'b0;
    end else if (term_push) begin
      cur_v_q <= 1'b0;
    end else if (!cur_v_q && !end_none) begin
      cur_v_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!cur_v_q && !end_none) begin
      cur_q <= end_idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
      pois_q <= '0;
    end else begin
      for (int p = 0; p < NPROG; p++) begin
        if (take_i && (take_idx_i == pidx_t'(p))) begin
          last_q[p] <= 1'b0;
          pois_q[p] <= 1'b0;
        end else begin
          if ((land_acc && land_last && (land_prog_i == pidx_t'(p))) ||
              (term_push && (cur_q == pidx_t'(p)))) begin
            last_q[p] <= 1'b1;
          end
          if (pois_fire && (cur_q == pidx_t'(p))) begin
            pois_q[p] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NPROG; p++) begin
      if (take_i && (take_idx_i == pidx_t'(p))) begin
        cnt_q[p] <= '0;
      end else if (land_acc && (land_prog_i == pidx_t'(p))) begin
        cnt_q[p] <= cnt_q[p] + pwc_t'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Push register, FIFO and credits
  // ---------------------------------------------------------------------------------------
  logic              push_q;
  xword_t            push_w_q;
  xword_t            xf_out;
  logic              xf_room;
  logic   [XC_W-1:0] xf_cnt;
  logic              xpop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q <= 1'b0;
    end else begin
      push_q <= land_acc || term_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (land_acc) begin
      push_w_q.sw.ctx  <= p_xctl_i[land_prog_i].ctx;
      push_w_q.sw.sect <= land_sect_i;
      push_w_q.sw.word <= land_word_i;
      push_w_q.sw.last <= land_last;
      push_w_q.data    <= land_data_i;
    end else if (term_push) begin
      push_w_q.sw.ctx  <= p_xctl_i[cur_q].ctx;
      push_w_q.sw.sect <= '0;
      push_w_q.sw.word <= '0;
      push_w_q.sw.last <= 1'b1;
      push_w_q.data    <= '0;
    end
  end

  // XSECTS sectors of stream words (over the platform's flop-memory limit in both
  // configurations): held in the two-port RAM wrapper.
  idn_fifo #(
      .T      (xword_t),
      .DEPTH  (XDEPTH),
      .USE_RAM(1'b1)
  ) u_xfifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_q),
      .in_ready_o (xf_room),
      .in_data_i  (push_w_q),
      .out_valid_o(xsw_valid_o),
      .out_ready_i(xsw_ready_i),
      .out_data_o (xf_out),
      .count_o    (xf_cnt)
  );

  assign xsw_o      = xf_out.sw;
  assign xsw_data_o = xf_out.data;
  assign xpop       = xsw_valid_o && xsw_ready_i;
  // New sectors wait while a failed accumulate waits to end, so its word finds a credit.
  assign x_room_o   = (32'(xcred_q) >= XW) && !term_pend;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xcred_q <= XC_W'(XDEPTH);
    end else begin
      xcred_q <= XC_W'(32'(xcred_q) - (x_take_i ? XW : 0) - (term_push ? 1 : 0) +
                       (xpop ? 1 : 0) + (x_ret_i ? 32'(x_ret_n_i) : 0));
    end
  end

`ifndef SYNTHESIS
  // Words in flight: pushed (register) or in the FIFO, never more than the credits taken.
  a_xfifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_q |-> xf_room)
  else $error("idn_dma_prog_xstr: stream word without a reserved place");
  a_xcred_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(xcred_q) + 32'(xf_cnt) + 32'(push_q) <= XDEPTH))
  else $error("idn_dma_prog_xstr: credits above the FIFO depth");
  a_take_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_take_i |-> x_room_o)
  else $error("idn_dma_prog_xstr: a sector reserved without room");
  // Every landing word of an accumulating program had its place reserved by its sector's
  // credit before its AXI read was issued, and no more words return than were reserved:
  // counted here from the issuer's and the landing path's pulses alone.
  logic [XC_W:0] resv_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_q <= '0;
    end else begin
      resv_q <= (XC_W + 1)'(32'(resv_q) + (x_take_i ? XW : 0) - (x_ret_i ? 32'(x_ret_n_i) : 0) -
                            (land_acc ? 1 : 0));
    end
  end
  a_land_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    land_acc |-> (32'(resv_q) + (x_take_i ? XW : 0) >= 1 + (x_ret_i ? 32'(x_ret_n_i) : 0)))
  else $error("idn_dma_prog_xstr: a stream word landed without a reserved place");
  a_ret_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    x_ret_i |-> (32'(resv_q) + (x_take_i ? XW : 0) >= 32'(x_ret_n_i)))
  else $error("idn_dma_prog_xstr: more words returned than reserved");
  a_resv_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(resv_q) <= XDEPTH)
  else $error("idn_dma_prog_xstr: more words reserved than the stream FIFO holds");
  a_xsw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xsw_valid_o && !xsw_ready_i |=> xsw_valid_o && $stable(
      xsw_o
  ) && $stable(
      xsw_data_o
  ))
  else $error("idn_dma_prog_xstr: stream word not held");
  a_poison_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xpoison_valid_o && !xpoison_ready_i |=> xpoison_valid_o && $stable(
      xpoison_o
  ))
  else $error("idn_dma_prog_xstr: poison not held");
  a_end_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cur_v_q |-> end_req_i[cur_q])
  else $error("idn_dma_prog_xstr: entry being ended left its retire condition");
  a_land_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    land_acc |-> !last_q[land_prog_i]
                 && (32'(cnt_q[land_prog_i]) < (32'(p_total_i[land_prog_i]) << XW_LOG)))
  else $error("idn_dma_prog_xstr: more words than the accumulating program has");
`endif

endmodule
