// idn_ram_sp_macro: one single-port ASAP7 RAM macro behind a uniform port.
// Function: instantiates the macro selected by MACRO (an idn_ram_pkg single-port index)
//   with the port widths of that macro. Only idn_ram_sp uses it, and only in builds with
//   IDN_ASAP7_MACROS defined; the macro modules come from the platform (synthesis) or from
//   simulation models.
// Latency: read data one cycle after a read (ce_i && !we_i); undefined after a write or an
//   idle cycle.
// Handshakes: none.
module idn_ram_sp_macro #(
    parameter int unsigned MACRO = 0,
    localparam int unsigned MACRO_W = idn_ram_pkg::idn_sp_width(MACRO),
    localparam int unsigned MACRO_AW = $clog2(idn_ram_pkg::idn_sp_depth(MACRO))
) (
    input  logic                clk_i,
    input  logic                ce_i,
    input  logic                we_i,
    input  logic [MACRO_AW-1:0] addr_i,
    input  logic [ MACRO_W-1:0] wdata_i,
    output logic [ MACRO_W-1:0] rdata_o
);

  case (MACRO)
    idn_ram_pkg::IDN_SP_64X21: begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    idn_ram_pkg::IDN_SP_64X25: begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    idn_ram_pkg::IDN_SP_64X28: begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    idn_ram_pkg::IDN_SP_64X256: begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    idn_ram_pkg::IDN_SP_128X64: begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    idn_ram_pkg::IDN_SP_256X32: begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    idn_ram_pkg::IDN_SP_256X34: begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    idn_ram_pkg::IDN_SP_256X256: begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    default:
    begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
  endcase

endmodule
