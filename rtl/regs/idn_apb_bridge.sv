// idn_apb_bridge: APB4 slave in the host domain, register requests in the core domain.
// Function: the first access-phase cycle of an APB transfer sends one idn_reg_req_t
//   through a handshake synchronizer into the core domain; the register file's response
//   comes back through a second handshake synchronizer and completes the transfer with
//   PREADY, PRDATA and PSLVERR. One transfer at a time.
// Latency: about 4 core cycles plus 5 host cycles from the access phase to PREADY.
// Handshakes: APB4 on the host side (PREADY low until the response); valid/ready for the
//   core-side request; the core-side response is a pulse held here until the synchronizer
//   takes it.
module idn_apb_bridge #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER
) (
    // Host domain: APB4 slave
    input  logic                  clk_host_i,
    input  logic                  rst_host_ni,
    input  idn_pkg::idn_apb_req_t apb_req_i,
    output idn_pkg::idn_apb_rsp_t apb_rsp_o,
    // Core domain: register requests and responses
    input  logic                  clk_core_i,
    input  logic                  rst_core_ni,
    output idn_pkg::idn_reg_req_t reg_req_o,
    output logic                  reg_req_valid_o,
    input  logic                  reg_req_ready_i,
    input  idn_pkg::idn_reg_rsp_t reg_rsp_i,
    input  logic                  reg_rsp_valid_i
);
  import idn_pkg::*;

  if (!idn_cfg_ok(CFG)) begin : g_cfg_check
    $error("idn_apb_bridge: illegal configuration");
  end

  typedef enum logic [1:0] {
    ST_IDLE,  // waiting for an access phase
    ST_SEND,  // request offered to the request synchronizer
    ST_WAIT,  // waiting for the response
    ST_DONE   // PREADY driven for one cycle
  } state_e;

  state_e       state_q;
  state_e       state_d;
  idn_reg_req_t req_q;
  logic         req_load;
  logic         req_src_valid;
  logic         req_src_ready;
  logic         rsp_dst_valid;
  logic         rsp_dst_ready;
  idn_reg_rsp_t rsp_dst;
  idn_reg_rsp_t rsp_q;
  logic         access;

  // Core-side response holding register
  logic         rsp_pend_q;
  idn_reg_rsp_t rsp_hold_q;
  logic         rsp_src_ready;

  // ---------------------------------------------------------------------------------------
  // Host domain
  // ---------------------------------------------------------------------------------------
  assign access = apb_req_i.psel && apb_req_i.penable;

  // PPROT carries no meaning for these registers.
  logic unused_pprot;
  assign unused_pprot = ^apb_req_i.pprot;

  always_comb begin
    state_d  = state_q;
    req_load = 1'b0;
    case (state_q)
      ST_IDLE: begin
        if (access) begin
          req_load = 1'b1;
          state_d  = ST_SEND;
        end
      end
      ST_SEND: begin
        if (req_src_ready) begin
          state_d = ST_WAIT;
        end
      end
      ST_WAIT: begin
        if (rsp_dst_valid) begin
          state_d = ST_DONE;
        end
      end
      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  assign req_src_valid = (state_q == ST_SEND);
  assign rsp_dst_ready = (state_q == ST_WAIT);

  always_ff @(posedge clk_host_i or negedge rst_host_ni) begin
    if (!rst_host_ni) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_host_i) begin
    if (req_load) begin
      req_q.write <= apb_req_i.pwrite;
      req_q.addr  <= apb_req_i.paddr;
      req_q.wdata <= apb_req_i.pwdata;
      req_q.wstrb <= apb_req_i.pwrite ? apb_req_i.pstrb : 4'h0;
    end
    if (rsp_dst_valid && rsp_dst_ready) begin
      rsp_q <= rsp_dst;
    end
  end

  assign apb_rsp_o.pready  = (state_q == ST_DONE);
  assign apb_rsp_o.prdata  = (state_q == ST_DONE) ? rsp_q.rdata : '0;
  assign apb_rsp_o.pslverr = (state_q == ST_DONE) && rsp_q.err;

  // ---------------------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------------------
  idn_handshake_sync #(
      .T(idn_reg_req_t)
  ) u_req_sync (
      .src_clk_i  (clk_host_i),
      .src_rst_ni (rst_host_ni),
      .src_valid_i(req_src_valid),
      .src_ready_o(req_src_ready),
      .src_data_i (req_q),
      .dst_clk_i  (clk_core_i),
      .dst_rst_ni (rst_core_ni),
      .dst_valid_o(reg_req_valid_o),
      .dst_ready_i(reg_req_ready_i),
      .dst_data_o (reg_req_o)
  );

  idn_handshake_sync #(
      .T(idn_reg_rsp_t)
  ) u_rsp_sync (
      .src_clk_i  (clk_core_i),
      .src_rst_ni (rst_core_ni),
      .src_valid_i(rsp_pend_q),
      .src_ready_o(rsp_src_ready),
      .src_data_i (rsp_hold_q),
      .dst_clk_i  (clk_host_i),
      .dst_rst_ni (rst_host_ni),
      .dst_valid_o(rsp_dst_valid),
      .dst_ready_i(rsp_dst_ready),
      .dst_data_o (rsp_dst)
  );

  // ---------------------------------------------------------------------------------------
  // Core domain: the response pulse is held until the synchronizer takes it.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      rsp_pend_q <= 1'b0;
    end else if (reg_rsp_valid_i) begin
      rsp_pend_q <= 1'b1;
    end else if (rsp_src_ready) begin
      rsp_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_core_i) begin
    if (reg_rsp_valid_i) begin
      rsp_hold_q <= reg_rsp_i;
    end
  end

`ifndef SYNTHESIS
  // One transfer at a time: a response never arrives while the previous one is held.
  a_rsp_single :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
    reg_rsp_valid_i |-> !rsp_pend_q);
  // The register request holds valid and payload until taken.
  a_reg_req_stable :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
    reg_req_valid_o && !reg_req_ready_i |=> reg_req_valid_o && $stable(
      reg_req_o
  ));
  // APB4: the master holds the transfer until PREADY.
  a_apb_hold :
  assert property (@(posedge clk_host_i) disable iff (!rst_host_ni)
    access && !apb_rsp_o.pready |=> access && $stable(
      apb_req_i.paddr
  ));
`endif

endmodule
