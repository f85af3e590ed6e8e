// idn_ram_pkg: technology RAM macro table and tiling choice for the RAM wrappers.
// Function: lists the single-port (one read/write port) and two-port (one read, one write
//   port) RAM macros of the ASAP7 platform with their word width, depth and outline area,
//   and picks, for a requested width and depth, the macro whose tiling (columns split the
//   word, rows split the address range) has the smallest total area, then the fewest
//   macros. Used at elaboration only.
// Latency, handshakes: none (definitions only).
package idn_ram_pkg;

  // Arrays up to this size stay flops; larger ones map to macros.
  localparam int unsigned IDN_RAM_FLOP_MAX_BITS = 4096;

  // Single-port macros, named depth x width like the macros.
  localparam int unsigned IDN_SP_NUM = 9;
  localparam int unsigned IDN_SP_64X21 = 0;
  localparam int unsigned IDN_SP_64X25 = 1;
  localparam int unsigned IDN_SP_64X28 = 2;
  localparam int unsigned IDN_SP_64X256 = 3;
  localparam int unsigned IDN_SP_128X64 = 4;
  localparam int unsigned IDN_SP_256X32 = 5;
  localparam int unsigned IDN_SP_256X34 = 6;
  localparam int unsigned IDN_SP_256X256 = 7;
  localparam int unsigned IDN_SP_2048X39 = 8;

  // Two-port macros.
  localparam int unsigned IDN_TP_NUM = 3;
  localparam int unsigned IDN_TP_32X46 = 0;
  localparam int unsigned IDN_TP_64X64 = 1;
  localparam int unsigned IDN_TP_128X64 = 2;

  function automatic int unsigned idn_sp_depth(int unsigned m);
    case (m)
      IDN_SP_64X21, IDN_SP_64X25, IDN_SP_64X28, IDN_SP_64X256: return 64;
      IDN_SP_128X64: return 128;
      IDN_SP_256X32, IDN_SP_256X34, IDN_SP_256X256: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned idn_sp_width(int unsigned m);
    case (m)
      IDN_SP_64X21: return 21;
      IDN_SP_64X25: return 25;
      IDN_SP_64X28: return 28;
      IDN_SP_64X256, IDN_SP_256X256: return 256;
      IDN_SP_128X64: return 64;
      IDN_SP_256X32: return 32;
      IDN_SP_256X34: return 34;
      default: return 39;
    endcase
  endfunction

  function automatic int unsigned idn_tp_depth(int unsigned m);
    case (m)
      IDN_TP_32X46: return 32;
      IDN_TP_64X64: return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned idn_tp_width(int unsigned m);
    case (m)
      IDN_TP_32X46: return 46;
      default: return 64;
    endcase
  endfunction

  // Outline areas of the macros in units of 0.01 square micrometers.
  function automatic int unsigned idn_sp_area(int unsigned m);
    case (m)
      IDN_SP_64X21: return 6171;
      IDN_SP_64X25: return 7866;
      IDN_SP_64X28: return 8778;
      IDN_SP_64X256: return 155610;
      IDN_SP_128X64: return 36115;
      IDN_SP_256X32: return 35112;
      IDN_SP_256X34: return 37506;
      IDN_SP_256X256: return 279300;
      default: return 338698;
    endcase
  endfunction

  function automatic int unsigned idn_tp_area(int unsigned m);
    case (m)
      IDN_TP_32X46: return 10214;
      IDN_TP_64X64: return 23408;
      default: return 28090;
    endcase
  endfunction

  function automatic int unsigned idn_ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // Macro index whose tiling of width x depth has the smallest area, then fewest macros.
  function automatic int unsigned idn_ram_pick(bit two_port, int unsigned width,
                                               int unsigned depth);
    int unsigned     best;
    longint unsigned best_area;
    longint unsigned best_count;
    longint unsigned area;
    longint unsigned count;
    int unsigned     num;
    int unsigned     mw;
    int unsigned     md;
    int unsigned     marea;
    best       = 0;
    best_area  = '1;
    best_count = '1;
    num        = two_port ? IDN_TP_NUM : IDN_SP_NUM;
    for (int unsigned m = 0; m < num; m++) begin
      mw    = two_port ? idn_tp_width(m) : idn_sp_width(m);
      md    = two_port ? idn_tp_depth(m) : idn_sp_depth(m);
      count = longint'(idn_ceil_div(width, mw)) * longint'(idn_ceil_div(depth, md));
      marea = two_port ? idn_tp_area(m) : idn_sp_area(m);
      area  = count * longint'(marea);
      if ((area < best_area) || ((area == best_area) && (count < best_count))) begin
        best       = m;
        best_area  = area;
        best_count = count;
      end
    end
    return best;
  endfunction

endpackage
