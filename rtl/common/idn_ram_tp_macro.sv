// idn_ram_tp_macro: one two-port ASAP7 register-file macro behind a uniform port.
// Function: instantiates the macro selected by MACRO (an idn_ram_pkg two-port index), one
//   write port and one read port on the same clock, write mask tied to all ones (whole-word
//   writes). Only idn_ram_tp uses it, and only in builds with IDN_ASAP7_MACROS defined.
// Latency: read data one cycle after a read (rd_en_i); undefined otherwise and when the
//   same word is written in the read cycle.
// Handshakes: none.
module idn_ram_tp_macro #(
    parameter int unsigned MACRO = 0,
    localparam int unsigned MACRO_W = idn_ram_pkg::idn_tp_width(MACRO),
    localparam int unsigned MACRO_AW = $clog2(idn_ram_pkg::idn_tp_depth(MACRO))
) (
    input  logic                clk_i,
    // Write port
    input  logic                wr_en_i,
    input  logic [MACRO_AW-1:0] wr_addr_i,
    input  logic [ MACRO_W-1:0] wr_data_i,
    // Read port
    input  logic                rd_en_i,
    input  logic [MACRO_AW-1:0] rd_addr_i,
    output logic [ MACRO_W-1:0] rd_data_o
);

  localparam logic [MACRO_W-1:0] FULL_MASK = '1;

  case (MACRO)
    idn_ram_pkg::IDN_TP_32X46: begin : g_32x46
      fakeregfile_32x46 u_macro (
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in (FULL_MASK),
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o)
      );
    end
    idn_ram_pkg::IDN_TP_64X64: begin : g_64x64
      fakeregfile_64x64 u_macro (
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in (FULL_MASK),
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o)
      );
    end
    default:
    begin : g_128x64
      fakeregfile_128x64 u_macro (
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in (FULL_MASK),
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o)
      );
    end
  endcase

endmodule
