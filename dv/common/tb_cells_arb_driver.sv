// tb_cells_arb_driver: requesters and downstream of an arbiter under test.
// Function: each of N requesters starts transfers of 1 to MAX_BEATS beats at random
//   (probability req_pct per idle cycle, also right after its previous transfer) and keeps
//   its request up until its beat is acknowledged; between beats of a transfer it may
//   pause (the grant stays locked). The downstream ready (ack_o, also high without a
//   grant) has probability ack_pct; lock_o is high on every beat but the last. Counts
//   transfers ended per requester.
module tb_cells_arb_driver #(
    parameter int unsigned N         = 4,
    parameter int unsigned MAX_BEATS = 4
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  int unsigned         req_pct,
    input  int unsigned         ack_pct,
    input  int unsigned         pause_pct,
    input  logic        [N-1:0] gnt_i,
    output logic        [N-1:0] req_o,
    output logic                ack_o,
    output logic                lock_o,
    output int unsigned         done_o   [N]
);

  int unsigned beats_left  [N];  // beats of the current transfer still to go (0: idle)
  logic        ack_rand;
  int unsigned owner_beats;

  // Combinational downstream: the lock follows the granted transfer.
  always_comb begin
    owner_beats = 0;
    for (int i = 0; i < N; i++) begin
      if (gnt_i[i]) owner_beats = beats_left[i];
    end
    ack_o  = ack_rand;  // the downstream ready, also without a grant
    lock_o = ack_o && (owner_beats > 1);
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < N; i++) begin
        beats_left[i] = 0;
        done_o[i]     = 0;
      end
      req_o    <= '0;
      ack_rand <= 1'b0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (gnt_i[i] && ack_o) begin
          beats_left[i]--;
          if (beats_left[i] == 0) begin
            done_o[i]++;
            // Back-to-back transfer: the request stays up.
            if (($urandom % 100) < req_pct) begin
              beats_left[i] = 1 + ($urandom % MAX_BEATS);
              req_o[i] <= 1'b1;
            end else begin
              req_o[i] <= 1'b0;
            end
          end else begin
            // Next beat of the same transfer, possibly after a pause.
            req_o[i] <= (($urandom % 100) >= pause_pct);
          end
        end else if (beats_left[i] == 0) begin
          if (($urandom % 100) < req_pct) begin
            beats_left[i] = 1 + ($urandom % MAX_BEATS);
            req_o[i] <= 1'b1;
          end else begin
            req_o[i] <= 1'b0;
          end
        end else if (!req_o[i]) begin
          // Paused between beats.
          req_o[i] <= (($urandom % 100) >= pause_pct);
        end
      end
      ack_rand <= (($urandom % 100) < ack_pct);
    end
  end

endmodule
