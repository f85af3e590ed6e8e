// idn_dma_stop: per-tag stop state of the DMA.
// Function: one bit per tag, set by an abort of the tag or by the first write error of one
//   of its deliveries, cleared by the tag's release from the recovery engine (sent once the
//   stopped command sends nothing more) or by its unstop pulse (the abort found no command
//   of the tag: nothing of it is in the DMA). A program fetch or a delivery accepted while its tag
//   is stopped starts in error, so an abort that comes before a program's fetch, or a
//   delivery still queued in the recovery engine when its tag failed, moves no data. A set
//   and a clear of one tag in the same cycle leave it set (the recovery engine sees the
//   abort or error and releases again). An unstop ends the stop for a query of the same
//   tag in its own cycle already, so the DMA takes an unstop before any fetch or delivery
//   of the tag in the same or a later cycle; an assertion checks that no unstop comes for
//   a tag whose fetch or delivery was taken as stopped. Tags at or above NUM_TAGS are ignored.
// Latency: a set or release is seen by the queries the next cycle (the paths add the
//   same-cycle abort and error terms themselves), an unstop in its own cycle.
// Handshakes: none; set, clear and query inputs are qualified by their valid; fetch_take_i
//   and dlv_take_i (a fetch or delivery accepted) are read by the assertions only.
module idn_dma_stop #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              abort_valid_i,
    input  idn_pkg::idn_tag_t abort_tag_i,
    input  logic              err_valid_i,
    input  idn_pkg::idn_tag_t err_tag_i,
    input  logic              rel_valid_i,
    input  idn_pkg::idn_tag_t rel_tag_i,
    input  logic              unstop_valid_i,
    input  idn_pkg::idn_tag_t unstop_tag_i,
    input  idn_pkg::idn_tag_t fetch_tag_i,
    output logic              fetch_stop_o,
    input  logic              fetch_take_i,    // assertions only
    input  idn_pkg::idn_tag_t dlv_tag_i,
    output logic              dlv_stop_o,
    input  logic              dlv_take_i       // assertions only
);

  import idn_pkg::*;

  localparam int unsigned NT = CFG.NUM_TAGS;
  localparam int unsigned TW = $clog2(NT);

  if (!idn_cfg_ok(CFG)) begin : g_cfg_check
    $fatal(1, "idn_dma_stop: illegal configuration");
  end

  logic [NT-1:0] stop_q;

  // A tag at or above NUM_TAGS (an abort register write, for instance) names no command: it
  // sets and clears nothing and is never stopped.
  function automatic logic in_range(idn_tag_t t);
    return 32'(t) < NT;
  endfunction

  logic abort_ok, err_ok, rel_ok, unstop_ok;
  assign abort_ok = abort_valid_i && in_range(abort_tag_i);
  assign err_ok = err_valid_i && in_range(err_tag_i);
  assign rel_ok = rel_valid_i && in_range(rel_tag_i);
  assign unstop_ok = unstop_valid_i && in_range(unstop_tag_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= '0;
    end else begin
      for (int i = 0; i < NT; i++) begin
        if ((abort_ok && (TW'(abort_tag_i) == TW'(i))) || (err_ok && (TW'(err_tag_i) == TW'(i))))
        begin
          stop_q[i] <= 1'b1;
        end else if ((rel_ok && (TW'(rel_tag_i) == TW'(i))) ||
                     (unstop_ok && (TW'(unstop_tag_i) == TW'(i)))) begin
          stop_q[i] <= 1'b0;
        end
      end
    end
  end

  // The unstop pulse says the abort found no command of the tag, so a fetch or delivery of
  // the tag in the unstop's cycle belongs to a later command: it is not stopped.
  logic fetch_unstop, dlv_unstop;
  assign fetch_unstop = unstop_ok && (unstop_tag_i == fetch_tag_i);
  assign dlv_unstop   = unstop_ok && (unstop_tag_i == dlv_tag_i);
  assign fetch_stop_o = in_range(fetch_tag_i) && stop_q[TW'(fetch_tag_i)] && !fetch_unstop;
  assign dlv_stop_o   = in_range(dlv_tag_i) && stop_q[TW'(dlv_tag_i)] && !dlv_unstop;

`ifndef SYNTHESIS
  // Order of the unstop against a later command of the tag. The recovery engine sends an
  // unstop only for an abort that found no command of the tag; a command snooped after that
  // abort has its program fetched (or a read delivered) no earlier than the unstop's cycle,
  // which the recovery engine argues from its latency. A fetch or delivery taken as stopped
  // is marked until the tag's release; an unstop for a marked tag means a command's fetch
  // or delivery was stopped by an abort that was not its own.
  logic [NT-1:0] stop_take_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_take_q <= '0;
    end else begin
      for (int i = 0; i < NT; i++) begin
        if ((fetch_take_i && fetch_stop_o && (TW'(fetch_tag_i) == TW'(i))) ||
            (dlv_take_i && dlv_stop_o && (TW'(dlv_tag_i) == TW'(i)))) begin
          stop_take_q[i] <= 1'b1;
        end else if (rel_ok && (TW'(rel_tag_i) == TW'(i))) begin
          stop_take_q[i] <= 1'b0;
        end
      end
    end
  end

  a_unstop_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    unstop_ok |-> !stop_take_q[TW'(unstop_tag_i)])
  else $error("idn_dma_stop: unstop of a tag whose fetch or delivery was taken as stopped");
  // A release ends the stop state unless an abort or error of the same tag comes with it.
  a_release_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rel_ok && !(abort_ok && (abort_tag_i == rel_tag_i)) && !(err_ok && (err_tag_i == rel_tag_i))
    |=> !stop_q[TW'($past(
      rel_tag_i
  ))])
  else $error("idn_dma_stop: release did not end the stop state");
  a_abort_sets :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_ok |=> stop_q[TW'($past(
      abort_tag_i
  ))])
  else $error("idn_dma_stop: abort did not stop the tag");
`endif

endmodule
