// idn_dma_stop: per-tag stop state of the DMA.
// Function: one bit per tag, set by an abort of the tag or by the first write error of one
//   of its deliveries, cleared by the tag's release from the recovery engine (sent once the
//   stopped command sends nothing more) or when the front end accepts a new command of the
//   tag. A program fetch or a delivery accepted while its tag is stopped starts in error, so
//   an abort that comes before a program's fetch, or a delivery still queued in the recovery
//   engine when its tag failed, moves no data. A stop applies only to the command of the tag
//   accepted before it: the acceptance of the next command clears it, so an abort of an idle
//   tag cannot stop a later command of the tag (its fetch comes after its acceptance). A set
//   and a clear of one tag in the same cycle leave it set (the recovery engine sees the
//   abort or error and releases again; an abort in the acceptance cycle applies to the new
//   command, as in the recovery engine). Tags at or above NUM_TAGS are ignored.
// Latency: a set or clear is seen by the queries the next cycle (the paths add the
//   same-cycle abort and error terms themselves).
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
    input  logic              cmd_valid_i,    // a command accepted by the front end
    input  idn_pkg::idn_tag_t cmd_tag_i,
    input  idn_pkg::idn_tag_t fetch_tag_i,
    output logic              fetch_stop_o,
    input  logic              fetch_take_i,   // assertions only
    input  idn_pkg::idn_tag_t dlv_tag_i,
    output logic              dlv_stop_o,
    input  logic              dlv_take_i      // assertions only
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

  logic abort_ok, err_ok, rel_ok, cmd_ok;
  assign abort_ok = abort_valid_i && in_range(abort_tag_i);
  assign err_ok   = err_valid_i && in_range(err_tag_i);
  assign rel_ok   = rel_valid_i && in_range(rel_tag_i);
  assign cmd_ok   = cmd_valid_i && in_range(cmd_tag_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= '0;
    end else begin
      for (int i = 0; i < NT; i++) begin
        if ((abort_ok && (TW'(abort_tag_i) == TW'(i))) || (err_ok && (TW'(err_tag_i) == TW'(i))))
        begin
          stop_q[i] <= 1'b1;
        end else if ((rel_ok && (TW'(rel_tag_i) == TW'(i))) ||
                     (cmd_ok && (TW'(cmd_tag_i) == TW'(i)))) begin
          stop_q[i] <= 1'b0;
        end
      end
    end
  end

  assign fetch_stop_o = in_range(fetch_tag_i) && stop_q[TW'(fetch_tag_i)];
  assign dlv_stop_o   = in_range(dlv_tag_i) && stop_q[TW'(dlv_tag_i)];

`ifndef SYNTHESIS
  // Order of a command's acceptance against the DMA's state of its tag. The front end
  // accepts a tag again only after the completion of its previous command, which the
  // recovery engine pushes only after every release of that command has been answered; so
  // nothing of the previous command is in the DMA then. A fetch or delivery taken as stopped
  // marks its tag until the tag's release: a marked tag must not be accepted (a stopped
  // command completed before its release), and a tag is not written by a delivery (write
  // error) in the cycle its next command is accepted. A fetch or delivery of a command
  // comes after its acceptance, never in the same cycle.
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

  a_accept_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_ok |-> !stop_take_q[TW'(cmd_tag_i)])
  else
    $error(
        "idn_dma_stop: tag %0d accepted again before the release of its stopped command", cmd_tag_i
    );
  a_accept_no_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_ok && err_ok |-> (cmd_tag_i != err_tag_i))
  else
    $error(
        "idn_dma_stop: write error of tag %0d in the cycle its next command is accepted", cmd_tag_i
    );
  a_accept_no_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_ok |-> !(fetch_take_i && (fetch_tag_i == cmd_tag_i)) &&
               !(dlv_take_i && (dlv_tag_i == cmd_tag_i)))
  else
    $error(
        "idn_dma_stop: fetch or delivery of tag %0d in the cycle its command is accepted", cmd_tag_i
    );
  // The acceptance ends the stop state unless an abort of the tag comes with it.
  a_accept_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_ok && !(abort_ok && (abort_tag_i == cmd_tag_i)) |=> !stop_q[TW'($past(
      cmd_tag_i
  ))])
  else $error("idn_dma_stop: acceptance did not end the stop state");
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
