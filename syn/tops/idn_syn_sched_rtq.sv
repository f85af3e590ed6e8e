// idn_syn_sched_rtq: synthesis top of the retry request queue
//   (idn_sched_rtq), a part of the die scheduler for its layout run.
// Function: idn_sched_rtq with the configuration of idn_syn_pkg (selected by IDN_CFG), port
//   for port.
// Latency, handshakes: those of idn_sched_rtq (wiring only).
module idn_syn_sched_rtq
  import idn_pkg::*;
  import idn_sched_pkg::*;
  import idn_syn_pkg::CFG;
#(
    localparam int unsigned NUM_DIES = CFG.NUM_CH * CFG.DIES_PER_CH,
    localparam int unsigned DW = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1,
    localparam int unsigned TW = $clog2(CFG.NUM_TAGS)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Commands accepted: the die of each tag
    input  logic                          cmd_valid_i,
    input  logic           [      TW-1:0] cmd_tag_i,
    input  logic           [      DW-1:0] cmd_die_i,
    // Retry requests from the recovery engine
    input  idn_retry_req_t                retry_i,
    input  logic                          retry_valid_i,
    output logic                          retry_ready_o,
    // Command store read port (fixed priority: this client is served last)
    output logic                          ram_req_o,
    output idn_tag_t                      ram_tag_o,
    input  logic                          ram_gnt_i,
    input  idn_cmd_t                      ram_data_i,
    // Hand-over to the die engines' request registers
    output logic           [NUM_DIES-1:0] rt_valid_o,
    input  logic           [NUM_DIES-1:0] rt_ready_i,
    output sch_rt_t                       rt_o,
    // The unit's remaining ports, as in its header
    input  idn_slot_t                     ram_head_i
);

  idn_sched_rtq #(
      .CFG(CFG)
  ) u_unit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_tag_i    (cmd_tag_i),
      .cmd_die_i    (cmd_die_i),
      .retry_i      (retry_i),
      .retry_valid_i(retry_valid_i),
      .retry_ready_o(retry_ready_o),
      .ram_req_o    (ram_req_o),
      .ram_tag_o    (ram_tag_o),
      .ram_gnt_i    (ram_gnt_i),
      .ram_data_i   (ram_data_i),
      .rt_valid_o   (rt_valid_o),
      .rt_ready_i   (rt_ready_i),
      .rt_o         (rt_o),
      .ram_head_i   (ram_head_i)
  );

endmodule
