// tb_chan_smoke_die: trivial die stub for the channel smoke bench.
// Function: one die on the channel bus, selected by its CE#: decodes the default ONFI
//   opcodes (read, two-plane read, column changes, program, two-plane program, erase,
//   status, read ID, reset), keeps a sparse page array and one page register per plane,
//   holds R/B# low for T_BUSY cycles after each array operation (forever when stuck_i),
//   and returns data-out bytes LAT cycles after their request.
// Latency, handshakes: none beyond the PHY interface.
module tb_chan_smoke_die #(
    parameter int unsigned B = 4,
    parameter int unsigned D = 4,
    parameter int unsigned DIE = 0,
    parameter int unsigned LAT = 4,
    parameter int unsigned PB = 8,
    parameter int unsigned PAGE_MAX = 20000
) (
    input  logic              clk_i,
    input  logic [D-1:0]      ce_n_i,
    input  logic              cle_i,
    input  logic              ale_i,
    input  logic [B-1:0]      we_i,
    input  logic [B-1:0]      re_i,
    input  logic [B-1:0][7:0] dq_i,
    input  int                t_busy_i,
    input  logic              stuck_i,
    output logic              rb_n_o,
    output logic [B-1:0]      ret_v_o,
    output logic [B-1:0][7:0] ret_d_o,
    output int                resets_o,
    output int                cache_cmds_o,
    output int                errors_o
);

  logic [7:0] array_mem[int][int];  // row, column
  logic [7:0] preg[2][PAGE_MAX];
  logic [7:0] creg[2][PAGE_MAX];  // cache register
  logic cmode = 1'b0;  // data output from the cache register
  int saved_busy = 0;  // busy time left of a suspended operation
  int col;
  int row;
  int plane;
  int addr_n;
  logic [7:0] cmd;
  logic stat_mode;
  int busy_cnt = 0;
  logic [7:0] id_bytes[4] = '{8'h2C, 8'hA4, 8'h08, 8'h32};
  logic [B-1:0] ret_v[LAT];
  logic [B-1:0][7:0] ret_d[LAT];
  int prog_rows[2];
  logic [1:0] prog_pend;

  initial begin
    resets_o = 0;
    cache_cmds_o = 0;
    errors_o = 0;
    prog_pend = '0;
    for (int i = 0; i < LAT; i++) ret_v[i] = '0;
  end

  task automatic load_plane(int r);
    int p;
    p = (r >> PB) & 1;
    for (int k = 0; k < PAGE_MAX; k++) begin
      preg[p][k] = (array_mem.exists(r) && array_mem[r].exists(k)) ? array_mem[r][k] : 8'hFF;
    end
  endtask

  always @(posedge clk_i) begin
    logic [B-1:0]      v;
    logic [B-1:0][7:0] d;
    for (int i = LAT - 1; i > 0; i--) begin
      ret_v[i] <= ret_v[i-1];
      ret_d[i] <= ret_d[i-1];
    end
    v = '0;
    d = '0;
    if (busy_cnt > 0 && !stuck_i) busy_cnt <= busy_cnt - 1;
    if (!ce_n_i[DIE]) begin
      if (cle_i && we_i[0]) begin
        cmd = dq_i[0];
        addr_n = 0;
        stat_mode = 1'b0;
        case (cmd)
          8'h00, 8'h05, 8'h06, 8'h90, 8'h60, 8'h80: ;
          8'h31: begin
            for (int k = 0; k < PAGE_MAX; k++) creg[plane][k] = preg[plane][k];
            load_plane(row);
            cmode = 1'b1;
            cache_cmds_o++;
            busy_cnt <= 20;
          end
          8'h3F: begin
            for (int k = 0; k < PAGE_MAX; k++) creg[plane][k] = preg[plane][k];
            cmode = 1'b1;
            cache_cmds_o++;
            busy_cnt <= 20;
          end
          8'h30, 8'h32: begin
            cmode = 1'b0;
            load_plane(row);
            busy_cnt <= (cmd == 8'h30) ? t_busy_i : 20;
          end
          8'h11, 8'h10: begin
            prog_rows[plane] = row;
            prog_pend[plane] = 1'b1;
            if (cmd == 8'h10) begin
              for (int p = 0; p < 2; p++) begin
                if (prog_pend[p]) begin
                  for (int k = 0; k < PAGE_MAX; k++) array_mem[prog_rows[p]][k] = preg[p][k];
                end
              end
              prog_pend = '0;
            end
            busy_cnt <= (cmd == 8'h10) ? t_busy_i : 20;
          end
          8'hD0: busy_cnt <= t_busy_i;
          8'h70, 8'h78: stat_mode = 1'b1;
          8'hE0: ;
          8'hFF: begin
            resets_o++;
            busy_cnt <= 10;
          end
          8'hA1: begin  // suspend (opcode programmed by the bench)
            saved_busy = busy_cnt;
            busy_cnt <= 20;
          end
          8'hA2: busy_cnt <= saved_busy;  // resume
          default: begin
            $display("IDN-TEST FAIL chan_smoke die %0d: unexpected command %h", DIE, cmd);
            errors_o++;
          end
        endcase
      end else if (ale_i && we_i[0]) begin
        if (cmd == 8'h78 || cmd == 8'h60) begin
          addr_n = addr_n + 1;
        end else if (cmd == 8'h90) begin
          col = 0;
        end else begin
          if (addr_n == 0) col = dq_i[0];
          if (addr_n == 1) col = col | (int'(dq_i[0]) << 8);
          if (addr_n == 2) row = dq_i[0];
          if (addr_n == 3) row = row | (int'(dq_i[0]) << 8);
          if (addr_n == 4) begin
            row   = row | (int'(dq_i[0]) << 16);
            plane = (row >> PB) & 1;
            if (cmd == 8'h80) for (int k = 0; k < PAGE_MAX; k++) preg[plane][k] = 8'hFF;
          end
          addr_n = addr_n + 1;
        end
      end else if (|we_i) begin
        for (int j = 0; j < B; j++) begin
          if (we_i[j]) begin
            preg[plane][col] = dq_i[j];
            col = col + 1;
          end
        end
      end
      if (|re_i) begin
        if (busy_cnt > 0 && !stat_mode) begin
          $display("IDN-TEST FAIL chan_smoke die %0d: data out while busy", DIE);
          errors_o++;
        end
        for (int j = 0; j < B; j++) begin
          if (re_i[j]) begin
            v[j] = 1'b1;
            if (stat_mode) d[j] = (busy_cnt > 0) ? 8'h80 : 8'hE0;
            else if (cmd == 8'h90) d[j] = id_bytes[j];
            else begin
              d[j] = cmode ? creg[plane][col] : preg[plane][col];
              col  = col + 1;
            end
          end
        end
      end
    end
    ret_v[0] <= v;
    ret_d[0] <= d;
  end

  assign rb_n_o  = (busy_cnt == 0);
  assign ret_v_o = ret_v[LAT-1];
  assign ret_d_o = ret_d[LAT-1];

endmodule
