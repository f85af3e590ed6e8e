// idn_syn_kes: synthesis top of one key equation solver (idn_kes).
// Function: idn_kes with the struct types of idn_syn_pkg on its ports, port for port.
// Latency, handshakes: those of idn_kes (wiring only).
module idn_syn_kes
  import idn_syn_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    // Syndromes of one sector
    input  syn_job_t syn_i,
    input  logic     syn_valid_i,
    output logic     syn_ready_o,
    // Reversed locator
    output loc_job_t loc_o,
    output logic     loc_valid_o,
    input  logic     loc_ready_i
);

  idn_kes #(
      .CFG      (CFG),
      .syn_job_t(syn_job_t),
      .loc_job_t(loc_job_t)
  ) u_unit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .syn_i      (syn_i),
      .syn_valid_i(syn_valid_i),
      .syn_ready_o(syn_ready_o),
      .loc_o      (loc_o),
      .loc_valid_o(loc_valid_o),
      .loc_ready_i(loc_ready_i)
  );

endmodule
