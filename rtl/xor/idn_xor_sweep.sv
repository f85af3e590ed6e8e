// idn_xor_sweep: clear and read-out sweeps of one XOR context over the two RAM banks.
// Function: a start (from idn_xor_ctx) first drains the read-modify-write pipeline (the
//   engine holds stream words from the start until the sweep ends), then owns both banks:
//   a clear writes zero to one row of each bank per cycle (context words / 2 cycles); a
//   read-out reads context word k (bank k[0], row k / 2) in order, one per cycle while the
//   four-entry output FIFO has room for it and the word in flight; a read-out of a poisoned
//   context sends one beat with poison and last set and a zero data word.
// Latency: a read issued in cycle c is pushed into the output FIFO in c + 1 and offered on
//   ro_valid_o in c + 2 (the FIFO's registered output). The first read issues two cycles
//   after the start at the earliest (drain state, then the first read).
// Handshakes: read-out valid/ready through the FIFO (both registered); the start has no
//   ready: idn_xor_ctx starts only while idle_o is high.
module idn_xor_sweep #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter type word_t = logic,
    parameter int unsigned RA_W = 8
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Start (from the command unit)
    input  logic                                           start_valid_i,
    input  logic                                           start_readout_i,
    input  logic                                           start_poisoned_i,
    input  logic                 [idn_pkg::IDN_XCTX_W-1:0] start_ctx_i,
    // Read-modify-write pipeline state
    input  logic                                           pipe_empty_i,
    // Sweep state
    output logic                                           idle_o,
    output logic                                           own_o,
    output logic                 [idn_pkg::IDN_XCTX_W-1:0] ctx_o,
    // RAM banks (write data is zero: only a clear writes)
    output logic                 [                    1:0] bank_req_o,
    output logic                 [                    1:0] bank_we_o,
    output logic                 [               RA_W-1:0] bank_addr_o,
    input  word_t                [                    1:0] bank_rdata_i,
    // Read-out stream
    output idn_pkg::idn_xor_ro_t                           ro_o,
    output word_t                                          ro_data_o,
    output logic                                           ro_valid_o,
    input  logic                                           ro_ready_i
);

  localparam int unsigned SECTS = CFG.PLANES * idn_pkg::idn_spp(CFG);
  localparam int unsigned DWORDS = idn_pkg::idn_data_words(CFG);
  localparam int unsigned CW = SECTS * DWORDS;  // words per context
  localparam int unsigned K_W = $clog2(CW);
  localparam int unsigned WD_W = $clog2(DWORDS);
  localparam int unsigned RO_DEPTH = 4;
  localparam int unsigned RC_W = $clog2(RO_DEPTH + 1);
  localparam logic [K_W-1:0] K_LAST = K_W'(CW - 1);
  localparam logic [K_W-1:0] ROW_LAST = K_W'(CW / 2 - 1);

  typedef enum logic [2:0] {
    SW_IDLE,
    SW_DRAIN,
    SW_CLEAR,
    SW_READ,
    SW_FLUSH,
    SW_PBEAT
  } sw_state_e;

  typedef struct packed {
    idn_pkg::idn_xor_ro_t ro;
    word_t                data;
  } ro_ent_t;

  sw_state_e                                      state_q;
  logic                                           readout_q;
  logic                                           poisoned_q;
  logic                 [idn_pkg::IDN_XCTX_W-1:0] ctx_q;
  logic                 [                K_W-1:0] pos_q;
  logic                                           rd_v_q;
  logic                                           rd_bank_q;
  idn_pkg::idn_xor_ro_t                           rd_ro_q;
  logic                                           issue;
  logic                                           last_pos;
  logic                 [                K_W-1:0] row_k;
  ro_ent_t                                        push_ent;
  logic                                           push_v;
  logic                                           push_rdy;
  ro_ent_t                                        pop_ent;
  logic                 [               RC_W-1:0] fifo_cnt;

  // Room check: entries held, the word in flight and this one fit in the FIFO, so the push
  // one cycle after a read never finds it full.
  assign issue = (state_q == SW_READ) && (32'(fifo_cnt) + 32'(rd_v_q) + 32'd1 <= RO_DEPTH);
  assign last_pos = (state_q == SW_CLEAR) ? (pos_q == ROW_LAST) : (pos_q == K_LAST);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SW_IDLE;
      pos_q   <= '0;
    end else begin
      unique case (state_q)
        SW_IDLE: begin
          pos_q <= '0;
          if (start_valid_i) begin
            state_q <= SW_DRAIN;
          end
        end
        SW_DRAIN: begin
          if (pipe_empty_i) begin
            if (!readout_q) begin
              state_q <= SW_CLEAR;
            end else if (poisoned_q) begin
              state_q <= SW_PBEAT;
            end else begin
              state_q <= SW_READ;
            end
          end
        end
        SW_CLEAR: begin
          pos_q <= pos_q + K_W'(1);
          if (last_pos) begin
            state_q <= SW_IDLE;
          end
        end
        SW_READ: begin
          if (issue) begin
            pos_q <= pos_q + K_W'(1);
            if (last_pos) begin
              state_q <= SW_FLUSH;
            end
          end
        end
        SW_FLUSH: begin
          state_q <= SW_IDLE;
        end
        SW_PBEAT: begin
          if (push_rdy) begin
            state_q <= SW_IDLE;
          end
        end
        default: state_q <= SW_IDLE;
      endcase
    end
  end

  // Start parameters (datapath-like: loaded on the start, read only while not idle)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readout_q  <= 1'b0;
      poisoned_q <= 1'b0;
      ctx_q      <= '0;
    end else if (start_valid_i && (state_q == SW_IDLE)) begin
      readout_q  <= start_readout_i;
      poisoned_q <= start_poisoned_i;
      ctx_q      <= start_ctx_i;
    end
  end

  assign idle_o = (state_q == SW_IDLE);
  assign own_o = (state_q == SW_CLEAR) || (state_q == SW_READ);
  assign ctx_o = ctx_q;

  // Row of the position: a clear steps rows, a read-out steps words (row = word / 2).
  assign row_k = (state_q == SW_CLEAR) ? pos_q : (pos_q >> 1);
  assign bank_addr_o = RA_W'((32'(ctx_q) << (K_W - 1)) | 32'(row_k));
  assign bank_we_o = {2{state_q == SW_CLEAR}};
  assign bank_req_o[0] = (state_q == SW_CLEAR) || (issue && !pos_q[0]);
  assign bank_req_o[1] = (state_q == SW_CLEAR) || (issue && pos_q[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_v_q <= 1'b0;
    end else begin
      rd_v_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      rd_bank_q      <= pos_q[0];
      rd_ro_q.sect   <= idn_pkg::idn_sect_t'(pos_q >> WD_W);
      rd_ro_q.word   <= idn_pkg::IDN_BWORD_W'(pos_q[WD_W-1:0]);
      rd_ro_q.last   <= last_pos;
      rd_ro_q.poison <= 1'b0;
    end
  end

  always_comb begin
    push_ent = '0;
    push_v   = 1'b0;
    if (rd_v_q) begin
      push_ent.ro   = rd_ro_q;
      push_ent.data = bank_rdata_i[rd_bank_q];
      push_v        = 1'b1;
    end else if (state_q == SW_PBEAT) begin
      push_ent.ro.last   = 1'b1;
      push_ent.ro.poison = 1'b1;
      push_v             = 1'b1;
    end
  end

  idn_fifo #(
      .T    (ro_ent_t),
      .DEPTH(RO_DEPTH)
  ) u_ro_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_v),
      .in_ready_o (push_rdy),
      .in_data_i  (push_ent),
      .out_valid_o(ro_valid_o),
      .out_ready_i(ro_ready_i),
      .out_data_o (pop_ent),
      .count_o    (fifo_cnt)
  );

  assign ro_o      = pop_ent.ro;
  assign ro_data_o = pop_ent.data;

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_v_q |-> push_rdy)
  else $error("idn_xor_sweep: read-out word returned with the output FIFO full");
  a_ro_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ro_valid_o && !ro_ready_i |=> ro_valid_o && $stable(
      ro_o
  ) && $stable(
      ro_data_o
  ))
  else $error("idn_xor_sweep: read-out beat dropped or changed under back-pressure");
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_i |-> (state_q == SW_IDLE))
  else $error("idn_xor_sweep: start while a sweep runs");
  a_own_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_o |-> pipe_empty_i)
  else $error("idn_xor_sweep: sweep owns the banks while stream words are in flight");
  a_req_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == SW_READ) |-> $onehot0(
      bank_req_o
  ))
  else $error("idn_xor_sweep: a read-out reads both banks in one cycle");
`endif

endmodule
