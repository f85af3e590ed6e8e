// idn_syn_fe_tags: layout top of the front end's tag table (idn_fe_tags, u_fe.u_tags).
// Function: idn_fe_tags with the configuration of idn_syn_pkg, port for port.
// Latency, handshakes: those of idn_fe_tags (wiring only).
module idn_syn_fe_tags
  import idn_syn_pkg::*;
#(
    localparam int unsigned META_W = 5
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Allocation (dispatch)
    input  logic                                 set_i,
    input  logic                                 set_cmd_i,
    input  idn_pkg::idn_tag_t                    set_tag_i,
    input  logic              [      META_W-1:0] set_meta_i,
    input  idn_pkg::idn_sgl_t                    set_sgl_i,
    output logic              [CFG.NUM_TAGS-1:0] busy_o,
    output logic              [CFG.NUM_TAGS-1:0] cplw_o,
    output logic                                 any_busy_o,
    // Completion write issued (completion writer)
    input  logic                                 cplw_i,
    input  idn_pkg::idn_tag_t                    cplw_tag_i,
    // Release (completion writer)
    input  logic                                 free_i,
    input  idn_pkg::idn_tag_t                    free_tag_i,
    // Meta read (completion writer)
    input  logic                                 meta_rd_en_i,
    input  idn_pkg::idn_tag_t                    meta_rd_tag_i,
    output logic              [      META_W-1:0] meta_rd_data_o,
    // Scatter list lookup (DMA)
    input  idn_pkg::idn_tag_t                    sgl_tag_i,
    input  logic                                 sgl_valid_i,
    output logic                                 sgl_ready_o,
    output idn_pkg::idn_sgl_t                    sgl_o,
    output logic                                 sgl_valid_o
);

  idn_fe_tags #(
      .CFG(CFG)
  ) u_unit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .set_i         (set_i),
      .set_cmd_i     (set_cmd_i),
      .set_tag_i     (set_tag_i),
      .set_meta_i    (set_meta_i),
      .set_sgl_i     (set_sgl_i),
      .busy_o        (busy_o),
      .cplw_o        (cplw_o),
      .any_busy_o    (any_busy_o),
      .cplw_i        (cplw_i),
      .cplw_tag_i    (cplw_tag_i),
      .free_i        (free_i),
      .free_tag_i    (free_tag_i),
      .meta_rd_en_i  (meta_rd_en_i),
      .meta_rd_tag_i (meta_rd_tag_i),
      .meta_rd_data_o(meta_rd_data_o),
      .sgl_tag_i     (sgl_tag_i),
      .sgl_valid_i   (sgl_valid_i),
      .sgl_ready_o   (sgl_ready_o),
      .sgl_o         (sgl_o),
      .sgl_valid_o   (sgl_valid_o)
  );

endmodule
