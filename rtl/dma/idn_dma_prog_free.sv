// idn_dma_prog_free: chain free of a failed or aborted program fetch.
// Function: takes one program entry at a time from cand_i (in error, nothing outstanding;
//   lowest entry first) and frees every slot of its chain (idn_free_req_t with prog = 1),
//   from the head. The successor of a slot is read through the next-slot lookup port before
//   the slot is freed: a freed slot may be reserved again at once and its link rewritten. The
//   chain length is the popcount of the fetch's sector mask (total_i), so the successor of
//   the last slot is never read. The walk requests the lookup port only while the issuer has
//   no lookup outstanding (iss_busy_i) and holds the issuer off (hold_o) from its request
//   until its own response is back. When the chain is freed, done_o stays high with the
//   entry index until done_ack_i.
// Latency: about 4 cycles per slot (lookup grant, 2-cycle response, free).
// Handshakes: nxt and free valid/ready, lookup responses in order without ready; done_o held
//   until done_ack_i.
module idn_dma_prog_free #(
    parameter  int unsigned NPROG = 4,
    localparam int unsigned PW    = $clog2(NPROG),
    localparam int unsigned CNT_W = idn_pkg::IDN_SECT_W + 1
) (
    input logic clk_i,
    input logic rst_ni,
    // Program entries
    input logic [NPROG-1:0] cand_i,  // in error, ready to be freed
    input idn_pkg::idn_slot_t [NPROG-1:0] head_i,
    input logic [NPROG-1:0][CNT_W-1:0] total_i,  // slots of the chain
    // Next-slot lookup (shared with the issuer)
    output idn_pkg::idn_slot_t nxt_slot_o,
    output logic nxt_valid_o,
    input logic nxt_ready_i,
    input idn_pkg::idn_slot_t nxt_rsp_i,
    input logic nxt_rsp_valid_i,
    input logic iss_busy_i,
    output logic hold_o,
    // Slot frees
    output idn_pkg::idn_free_req_t free_o,
    output logic free_valid_o,
    input logic free_ready_i,
    // Chain freed
    output logic done_o,
    output logic [PW-1:0] done_prog_o,
    input logic done_ack_i
);

  import idn_pkg::*;

  typedef logic [PW-1:0] pidx_t;
  typedef logic [CNT_W-1:0] cnt_t;

  typedef enum logic [2:0] {
    W_IDLE = 3'd0,
    W_LOOK = 3'd1,  // successor lookup requested
    W_WAIT = 3'd2,  // successor lookup response due
    W_FREE = 3'd3,  // slot free requested
    W_DONE = 3'd4   // chain freed
  } walk_e;

  walk_e     walk_q;
  walk_e     walk_d;
  pidx_t     prog_q;
  idn_slot_t slot_q;
  idn_slot_t next_q;
  cnt_t      left_q;  // slots of the chain not yet freed
  pidx_t     pick_idx;
  logic      pick_none;
  logic      start;
  logic      look;
  logic      freed;

  // Picked only while idle: the entry under way stays a candidate until done_ack_i.
  idn_lzc #(
      .WIDTH(NPROG)
  ) u_pick (
      .in_i   (cand_i),
      .cnt_o  (pick_idx),
      .empty_o(pick_none)
  );

  assign start  = (walk_q == W_IDLE) && !pick_none;
  assign look   = (walk_q == W_LOOK) && !iss_busy_i;
  assign freed  = (walk_q == W_FREE) && free_ready_i;
  assign hold_o = (walk_q == W_LOOK) || (walk_q == W_WAIT);

  always_comb begin
    walk_d = walk_q;
    unique case (walk_q)
      W_IDLE: begin
        if (start) begin
          if (total_i[pick_idx] == '0) walk_d = W_DONE;
          else if (total_i[pick_idx] == cnt_t'(1)) walk_d = W_FREE;
          else walk_d = W_LOOK;
        end
      end
      W_LOOK:  if (look && nxt_ready_i) walk_d = W_WAIT;
      W_WAIT:  if (nxt_rsp_valid_i) walk_d = W_FREE;
      W_FREE: begin
        if (freed) begin
          if (left_q == cnt_t'(1)) walk_d = W_DONE;
          else if (left_q == cnt_t'(2)) walk_d = W_FREE;
          else walk_d = W_LOOK;
        end
      end
      W_DONE:  if (done_ack_i) walk_d = W_IDLE;
      default: walk_d = W_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= W_IDLE;
    end else begin
      walk_q <= walk_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      prog_q <= pick_idx;
      slot_q <= head_i[pick_idx];
      left_q <= total_i[pick_idx];
    end
    if ((walk_q == W_WAIT) && nxt_rsp_valid_i) begin
      next_q <= nxt_rsp_i;
    end
    if (freed) begin
      slot_q <= next_q;
      left_q <= left_q - cnt_t'(1);
    end
  end

  assign nxt_valid_o  = look;
  assign nxt_slot_o   = slot_q;
  assign free_valid_o = (walk_q == W_FREE);
  assign free_o.prog  = 1'b1;
  assign free_o.slot  = slot_q;
  assign done_o       = (walk_q == W_DONE);
  assign done_prog_o  = prog_q;

`ifndef SYNTHESIS
  a_free_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_o && !free_ready_i |=> free_valid_o && $stable(
      free_o
  ))
  else $error("idn_dma_prog_free: slot free not held");
  a_nxt_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    nxt_valid_o && !nxt_ready_i |=> nxt_valid_o && $stable(
      nxt_slot_o
  ))
  else $error("idn_dma_prog_free: lookup not held");
  a_rsp_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (walk_q == W_WAIT) && nxt_rsp_valid_i |-> !iss_busy_i)
  else $error("idn_dma_prog_free: lookup response with two owners");
  a_walk_cand :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (walk_q != W_IDLE) |-> cand_i[prog_q])
  else $error("idn_dma_prog_free: chain free of an entry that is not in error and drained");
`endif

endmodule
