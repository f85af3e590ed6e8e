// tb_cells_ram_2clk_env: checks one idn_ram_2clk and a RAM-backed idn_fifo_async.
// Function: (1) random writes on wr_clk_i and random reads on rd_clk_i against a reference
//   array with the time of each word's last write; a read is checked in the next read
//   cycle when the word was written before the previous read clock edge (the wrapper's
//   defined case). (2) A flop FIFO and a RAM-backed FIFO of the same depth driven with the
//   same inputs: wr_ready_o, rd_valid_o and, while valid, rd_data_o must be equal in
//   every cycle (same latency, same full and empty), and the words come out in order.
//   The reset goes through one idn_rst_sync per domain; done_o rises after CYCLES read
//   cycles.
module tb_cells_ram_2clk_env #(
    parameter int unsigned WIDTH  = 40,
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned CYCLES = 20000,
    parameter string       TAG    = "ram_2clk"
) (
    input  logic        wr_clk_i,
    input  logic        rd_clk_i,
    input  logic        rst_ni,       // raw reset, asynchronous to both clocks
    input  int unsigned wr_busy_pct,
    input  int unsigned rd_busy_pct,
    output logic        done_o,
    output int unsigned reads_o,      // RAM reads checked
    output int unsigned words_o       // FIFO words checked
);
  import cells_tb_pkg::*;

  localparam int unsigned AW = $clog2(DEPTH);
  typedef logic [WIDTH-1:0] word_t;

  // Whole 32-bit random words, then truncated.
  function automatic word_t rand_word();
    logic [((WIDTH + 31) / 32) * 32 - 1:0] v;
    for (int i = 0; i < (WIDTH + 31) / 32; i++) begin
      v[i*32+:32] = $urandom;
    end
    return v[WIDTH-1:0];
  endfunction

  // ---------------------------------------------------------------------------------------
  // (1) The RAM alone
  // ---------------------------------------------------------------------------------------
  logic             wr_en;
  logic    [AW-1:0] wr_addr;
  word_t            wr_data;
  logic             rd_en;
  logic    [AW-1:0] rd_addr;
  word_t            rd_data;
  word_t            model   [DEPTH];
  bit               written [DEPTH];
  realtime          wtime   [DEPTH];

  idn_ram_2clk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .wr_clk_i (wr_clk_i),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_clk_i (rd_clk_i),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  // The two clocks never have coinciding edges (set by the top), so the reference update
  // at a write edge and the read decision at a read edge never race.
  initial begin
    wr_en   = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    forever begin
      @(posedge wr_clk_i);
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
        wtime[wr_addr]   = $realtime;
      end
      #0.1ns;
      wr_en   = ($urandom % 3) != 0;
      wr_addr = AW'($urandom % DEPTH);
      wr_data = rand_word();
    end
  end

  initial begin
    realtime prev_edge;
    bit      check_q;
    word_t   exp_q;
    rd_en     = 1'b0;
    rd_addr   = '0;
    reads_o   = 0;
    done_o    = 1'b0;
    check_q   = 1'b0;
    prev_edge = 0.0;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      @(posedge rd_clk_i);
      if (check_q) begin
        reads_o++;
        if (rd_data !== exp_q) begin
          cells_test_ctrl::error($sformatf("%s: RAM read %0h, expected %0h", TAG, rd_data, exp_q));
        end
      end
      // The word sampled at this edge is defined when its last write was before the
      // previous read edge.
      check_q   = rd_en && written[rd_addr] && (wtime[rd_addr] < prev_edge);
      exp_q     = model[rd_addr];
      prev_edge = $realtime;
      #0.1ns;
      rd_en   = ($urandom % 3) != 0;
      rd_addr = AW'($urandom % DEPTH);
    end
    @(posedge rd_clk_i);
    if (reads_o < CYCLES / 8) begin
      cells_test_ctrl::error($sformatf("%s: only %0d RAM reads checked", TAG, reads_o));
    end
    done_o = 1'b1;
  end

  // ---------------------------------------------------------------------------------------
  // (2) Flop FIFO and RAM FIFO in lockstep
  // ---------------------------------------------------------------------------------------
  logic                      wr_rst_n;
  logic                      rd_rst_n;
  logic                      f_wr_valid;
  word_t                     f_wr_data;
  logic                      f_rd_ready;
  logic                      flop_wr_ready;
  logic                      flop_rd_valid;
  word_t                     flop_rd_data;
  logic                      ram_wr_ready;
  logic                      ram_rd_valid;
  word_t                     ram_rd_data;

  cells_scoreboard #(word_t) sb = new({TAG, "_fifo"});

  idn_rst_sync u_wr_rst (
      .clk_i (wr_clk_i),
      .rst_ni(rst_ni),
      .rst_no(wr_rst_n)
  );

  idn_rst_sync u_rd_rst (
      .clk_i (rd_clk_i),
      .rst_ni(rst_ni),
      .rst_no(rd_rst_n)
  );

  idn_fifo_async #(
      .T      (word_t),
      .DEPTH  (DEPTH),
      .USE_RAM(1'b0)
  ) u_fifo_flop (
      .wr_clk_i  (wr_clk_i),
      .wr_rst_ni (wr_rst_n),
      .wr_valid_i(f_wr_valid),
      .wr_ready_o(flop_wr_ready),
      .wr_data_i (f_wr_data),
      .rd_clk_i  (rd_clk_i),
      .rd_rst_ni (rd_rst_n),
      .rd_valid_o(flop_rd_valid),
      .rd_ready_i(f_rd_ready),
      .rd_data_o (flop_rd_data)
  );

  idn_fifo_async #(
      .T      (word_t),
      .DEPTH  (DEPTH),
      .USE_RAM(1'b1)
  ) u_fifo_ram (
      .wr_clk_i  (wr_clk_i),
      .wr_rst_ni (wr_rst_n),
      .wr_valid_i(f_wr_valid),
      .wr_ready_o(ram_wr_ready),
      .wr_data_i (f_wr_data),
      .rd_clk_i  (rd_clk_i),
      .rd_rst_ni (rd_rst_n),
      .rd_valid_o(ram_rd_valid),
      .rd_ready_i(f_rd_ready),
      .rd_data_o (ram_rd_data)
  );

  always @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      f_wr_valid <= 1'b0;
    end else if (!f_wr_valid || flop_wr_ready) begin
      f_wr_valid <= (($urandom % 100) >= wr_busy_pct);
      f_wr_data  <= rand_word();
    end
  end

  always @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      f_rd_ready <= 1'b0;
    end else begin
      f_rd_ready <= (($urandom % 100) >= rd_busy_pct);
    end
  end

  always @(negedge rst_ni) begin
    sb.clear();
    sb.popped = 0;
    words_o   = 0;
  end

  always @(posedge wr_clk_i) begin
    if (wr_rst_n) begin
      if (ram_wr_ready !== flop_wr_ready) begin
        cells_test_ctrl::error($sformatf(
                               "%s: wr_ready RAM %b, flops %b", TAG, ram_wr_ready, flop_wr_ready));
      end
      if (f_wr_valid && flop_wr_ready) begin
        sb.push(f_wr_data);
      end
    end
  end

  always @(posedge rd_clk_i) begin
    if (rd_rst_n) begin
      if (ram_rd_valid !== flop_rd_valid) begin
        cells_test_ctrl::error($sformatf(
                               "%s: rd_valid RAM %b, flops %b", TAG, ram_rd_valid, flop_rd_valid));
      end else if (ram_rd_valid && (ram_rd_data !== flop_rd_data)) begin
        cells_test_ctrl::error($sformatf(
                               "%s: rd_data RAM %0h, flops %0h", TAG, ram_rd_data, flop_rd_data));
      end
      if (flop_rd_valid && f_rd_ready) begin
        sb.check(flop_rd_data);
        words_o = sb.popped;
      end
    end
  end

endmodule
