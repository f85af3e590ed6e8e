// idn_axi_bridge: AXI4 clock-domain bridge between the host clock and the core clock.
// Function: one asynchronous FIFO (idn_fifo_async) per AXI channel: AW, W and AR from the
//   core side to the host side, B and R back; W and R keep their entries in a two-clock
//   RAM (idn_ram_2clk), AW, AR and B in flops. The host half holds only the
//   FIFO write or read sides and their pointer synchronizers. Depths: W and R 16 entries,
//   more than the pointer round trip (about 4 host plus 4 core cycles, under 10 host
//   cycles), so a burst streams at one beat per cycle of the slower clock; AW, AR and B
//   8 entries, since addresses and write responses come at most once per burst. The
//   outstanding limits (32 reads, 16 writes) are kept by the AXI master's ID pools; the
//   bridge adds no ordering, splitting or ID change.
// Latency: about STAGES + 2 cycles of the receiving clock per channel (STAGES = 2).
// Handshakes: AXI4 valid/ready on both sides; the FIFO ready and valid outputs are
//   registered. Both resets are asserted together.
module idn_axi_bridge #(
    parameter idn_pkg::idn_cfg_t CFG       = idn_pkg::IDN_CFG_DATACENTER,
    parameter type               axi_req_t = logic,
    parameter type               axi_rsp_t = logic
) (
    // Host side: the block's AXI4 master port
    input  logic     clk_host_i,
    input  logic     rst_host_ni,
    output axi_req_t m_axi_req_o,
    input  axi_rsp_t m_axi_rsp_i,
    // Core side: from the AXI master
    input  logic     clk_core_i,
    input  logic     rst_core_ni,
    input  axi_req_t s_axi_req_i,
    output axi_rsp_t s_axi_rsp_o
);

  localparam int unsigned ADDR_DEPTH = 8;  // AW, AR, B
  localparam int unsigned DATA_DEPTH = 16;  // W, R
  localparam int unsigned AX_W = $bits(s_axi_req_i.aw);
  localparam int unsigned W_W = $bits(s_axi_req_i.w);
  localparam int unsigned B_W = $bits(m_axi_rsp_i.b);
  localparam int unsigned R_W = $bits(m_axi_rsp_i.r);

  if (!idn_pkg::idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_axi_bridge: illegal configuration");
  end

  typedef logic [AX_W-1:0] ax_vec_t;
  typedef logic [W_W-1:0] w_vec_t;
  typedef logic [B_W-1:0] b_vec_t;
  typedef logic [R_W-1:0] r_vec_t;

  ax_vec_t aw_host;
  ax_vec_t ar_host;
  w_vec_t  w_host;
  b_vec_t  b_core;
  r_vec_t  r_core;
  logic    aw_host_valid;
  logic    ar_host_valid;
  logic    w_host_valid;
  logic    b_core_valid;
  logic    r_core_valid;
  logic    aw_core_ready;
  logic    ar_core_ready;
  logic    w_core_ready;
  logic    b_host_ready;
  logic    r_host_ready;

  // Core to host: AW
  idn_fifo_async #(
      .T    (ax_vec_t),
      .DEPTH(ADDR_DEPTH)
  ) u_aw (
      .wr_clk_i  (clk_core_i),
      .wr_rst_ni (rst_core_ni),
      .wr_valid_i(s_axi_req_i.aw_valid),
      .wr_ready_o(aw_core_ready),
      .wr_data_i (s_axi_req_i.aw),
      .rd_clk_i  (clk_host_i),
      .rd_rst_ni (rst_host_ni),
      .rd_valid_o(aw_host_valid),
      .rd_ready_i(m_axi_rsp_i.aw_ready),
      .rd_data_o (aw_host)
  );

  // Core to host: W
  idn_fifo_async #(
      .T      (w_vec_t),
      .DEPTH  (DATA_DEPTH),
      .USE_RAM(1'b1)
  ) u_w (
      .wr_clk_i  (clk_core_i),
      .wr_rst_ni (rst_core_ni),
      .wr_valid_i(s_axi_req_i.w_valid),
      .wr_ready_o(w_core_ready),
      .wr_data_i (s_axi_req_i.w),
      .rd_clk_i  (clk_host_i),
      .rd_rst_ni (rst_host_ni),
      .rd_valid_o(w_host_valid),
      .rd_ready_i(m_axi_rsp_i.w_ready),
      .rd_data_o (w_host)
  );

  // Core to host: AR
  idn_fifo_async #(
      .T    (ax_vec_t),
      .DEPTH(ADDR_DEPTH)
  ) u_ar (
      .wr_clk_i  (clk_core_i),
      .wr_rst_ni (rst_core_ni),
      .wr_valid_i(s_axi_req_i.ar_valid),
      .wr_ready_o(ar_core_ready),
      .wr_data_i (s_axi_req_i.ar),
      .rd_clk_i  (clk_host_i),
      .rd_rst_ni (rst_host_ni),
      .rd_valid_o(ar_host_valid),
      .rd_ready_i(m_axi_rsp_i.ar_ready),
      .rd_data_o (ar_host)
  );

  // Host to core: B
  idn_fifo_async #(
      .T    (b_vec_t),
      .DEPTH(ADDR_DEPTH)
  ) u_b (
      .wr_clk_i  (clk_host_i),
      .wr_rst_ni (rst_host_ni),
      .wr_valid_i(m_axi_rsp_i.b_valid),
      .wr_ready_o(b_host_ready),
      .wr_data_i (m_axi_rsp_i.b),
      .rd_clk_i  (clk_core_i),
      .rd_rst_ni (rst_core_ni),
      .rd_valid_o(b_core_valid),
      .rd_ready_i(s_axi_req_i.b_ready),
      .rd_data_o (b_core)
  );

  // Host to core: R
  idn_fifo_async #(
      .T      (r_vec_t),
      .DEPTH  (DATA_DEPTH),
      .USE_RAM(1'b1)
  ) u_r (
      .wr_clk_i  (clk_host_i),
      .wr_rst_ni (rst_host_ni),
      .wr_valid_i(m_axi_rsp_i.r_valid),
      .wr_ready_o(r_host_ready),
      .wr_data_i (m_axi_rsp_i.r),
      .rd_clk_i  (clk_core_i),
      .rd_rst_ni (rst_core_ni),
      .rd_valid_o(r_core_valid),
      .rd_ready_i(s_axi_req_i.r_ready),
      .rd_data_o (r_core)
  );

  always_comb begin
    m_axi_req_o          = '0;
    m_axi_req_o.aw       = aw_host;
    m_axi_req_o.aw_valid = aw_host_valid;
    m_axi_req_o.w        = w_host;
    m_axi_req_o.w_valid  = w_host_valid;
    m_axi_req_o.b_ready  = b_host_ready;
    m_axi_req_o.ar       = ar_host;
    m_axi_req_o.ar_valid = ar_host_valid;
    m_axi_req_o.r_ready  = r_host_ready;
  end

  always_comb begin
    s_axi_rsp_o          = '0;
    s_axi_rsp_o.aw_ready = aw_core_ready;
    s_axi_rsp_o.w_ready  = w_core_ready;
    s_axi_rsp_o.b        = b_core;
    s_axi_rsp_o.b_valid  = b_core_valid;
    s_axi_rsp_o.ar_ready = ar_core_ready;
    s_axi_rsp_o.r        = r_core;
    s_axi_rsp_o.r_valid  = r_core_valid;
  end

`ifndef SYNTHESIS
  // AXI handshake stability on the core port's outputs (B and R) and on the host port.
  a_core_b_stable :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
    s_axi_rsp_o.b_valid && !s_axi_req_i.b_ready |=>
      s_axi_rsp_o.b_valid && $stable(
      s_axi_rsp_o.b
  ));
  a_core_r_stable :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
    s_axi_rsp_o.r_valid && !s_axi_req_i.r_ready |=>
      s_axi_rsp_o.r_valid && $stable(
      s_axi_rsp_o.r
  ));
  a_host_aw_stable :
  assert property (@(posedge clk_host_i) disable iff (!rst_host_ni)
    m_axi_req_o.aw_valid && !m_axi_rsp_i.aw_ready |=>
      m_axi_req_o.aw_valid && $stable(
      m_axi_req_o.aw
  ));
  a_host_w_stable :
  assert property (@(posedge clk_host_i) disable iff (!rst_host_ni)
    m_axi_req_o.w_valid && !m_axi_rsp_i.w_ready |=>
      m_axi_req_o.w_valid && $stable(
      m_axi_req_o.w
  ));
  a_host_ar_stable :
  assert property (@(posedge clk_host_i) disable iff (!rst_host_ni)
    m_axi_req_o.ar_valid && !m_axi_rsp_i.ar_ready |=>
      m_axi_req_o.ar_valid && $stable(
      m_axi_req_o.ar
  ));
  a_host_b_stable :
  assert property (@(posedge clk_host_i) disable iff (!rst_host_ni)
    m_axi_rsp_i.b_valid && !m_axi_req_o.b_ready |=>
      m_axi_rsp_i.b_valid && $stable(
      m_axi_rsp_i.b
  ));
  a_host_r_stable :
  assert property (@(posedge clk_host_i) disable iff (!rst_host_ni)
    m_axi_rsp_i.r_valid && !m_axi_req_o.r_ready |=>
      m_axi_rsp_i.r_valid && $stable(
      m_axi_rsp_i.r
  ));
`endif

endmodule
