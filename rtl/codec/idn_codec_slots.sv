// idn_codec_slots: slot tracking of the codec for aborts.
// Function: per buffer slot, busy (a job of the codec holds it: set when the job is
//   accepted, cleared when its result or encode done leaves the codec or is dropped), the
//   owning tag, and kill (the job's tag was aborted while it was in the codec). An abort
//   kills every busy slot of the tag in the cycle after the pulse. A killed job's result
//   is dropped and its remaining buffer writes of the correction unit are skipped; the
//   lanes and solvers finish it as usual. A new job for a busy slot waits at the dispatch,
//   so a late write of an aborted job never reaches a slot given to a new job.
// Latency: busy and kill are registered: updated the cycle after the event.
// Handshakes: pulses in (accept, releases, abort); levels out.
module idn_codec_slots #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter int unsigned N_REL = 2
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Job accepted by the dispatch
    input  logic                                     acc_valid_i,
    input  idn_pkg::idn_slot_t                       acc_slot_i,
    input  idn_pkg::idn_tag_t                        acc_tag_i,
    // Result or encode done of a slot left the codec (or was dropped)
    input  logic               [          N_REL-1:0] rel_valid_i,
    input  idn_pkg::idn_slot_t [          N_REL-1:0] rel_slot_i,
    // Abort pulse of the register file
    input  logic                                     abort_valid_i,
    input  idn_pkg::idn_tag_t                        abort_tag_i,
    // Per slot state
    output logic               [CFG.BUF_SECTORS-1:0] busy_o,
    output logic               [CFG.BUF_SECTORS-1:0] kill_o
);

  if (!idn_pkg::idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_codec_slots: illegal configuration");
  end

  localparam int unsigned NS = CFG.BUF_SECTORS;
  localparam int unsigned SI_W = $clog2(NS);  // slot index into the slot state

  logic              [NS-1:0] busy_q;
  logic              [NS-1:0] kill_q;
  idn_pkg::idn_tag_t [NS-1:0] owner_q;
  logic              [NS-1:0] rel_hit;

  always_comb begin
    rel_hit = '0;
    for (int unsigned r = 0; r < N_REL; r++) begin
      if (rel_valid_i[r]) begin
        rel_hit[rel_slot_i[r][SI_W-1:0]] = 1'b1;
      end
    end
  end

  for (genvar s = 0; s < NS; s++) begin : g_slot
    logic acc_hit;
    assign acc_hit = acc_valid_i && (acc_slot_i == idn_pkg::idn_slot_t'(s));
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q[s] <= 1'b0;
        kill_q[s] <= 1'b0;
      end else if (acc_hit) begin
        busy_q[s] <= 1'b1;
        kill_q[s] <= 1'b0;
      end else if (rel_hit[s]) begin
        busy_q[s] <= 1'b0;
        kill_q[s] <= 1'b0;
      end else if (abort_valid_i && busy_q[s] && (owner_q[s] == abort_tag_i)) begin
        kill_q[s] <= 1'b1;
      end
    end
    always_ff @(posedge clk_i) begin
      if (acc_hit) begin
        owner_q[s] <= acc_tag_i;
      end
    end
  end

  assign busy_o = busy_q;
  assign kill_o = kill_q;

`ifndef SYNTHESIS
  // A slot holds one job of the codec at a time; a slot is released only while busy
  a_acc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    acc_valid_i |-> !busy_q[acc_slot_i[SI_W-1:0]]);
  for (genvar r = 0; r < N_REL; r++) begin : g_rel_sva
    a_rel_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_valid_i[r] |-> busy_q[rel_slot_i[r][SI_W-1:0]]);
    a_rel_acc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_valid_i[r] && acc_valid_i |-> rel_slot_i[r] != acc_slot_i);
  end
  a_kill_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (kill_q & ~busy_q) == '0);
`endif

endmodule
