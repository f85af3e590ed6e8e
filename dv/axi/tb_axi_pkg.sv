// tb_axi_pkg: types, constants and classes of the AXI master and AXI bridge testbenches.
// Function: declares the configuration-dependent structs for the configuration selected
//   by IDN_CFG, the reference functions of the specification (burst splitting at 4 KiB and
//   256 beats, error pages, memory fill pattern) and includes one class per file.
// Latency, handshakes: none.
`include "idn_typedefs.svh"
package tb_axi_pkg;
  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

  localparam int unsigned N_RD = 2;
  localparam int unsigned N_WR = 2;
  localparam int unsigned BPB = CFG.AXI_DW / 8;
  localparam int unsigned BEATS_4K = 4096 / BPB;

  // Test knobs shared by the model and the clients.
  typedef struct {
    int unsigned lat_min;        // slave latency from address (or last W) to first response
    int unsigned lat_max;
    int unsigned ready_pct;      // probability in percent of each slave ready being high
    int unsigned cli_ready_pct;  // probability of client data/response ready
    int unsigned cli_valid_pct;  // probability of client write data valid
    bit          err_en;         // error pages answer SLVERR or DECERR
    bit          interleave;     // R beats of different IDs interleave
  } knobs_t;

  // Reference burst count of one request: the specification's split rule (never cross a
  // 4 KiB boundary, at most 256 beats), written independently of the RTL.
  function automatic int unsigned ref_bursts(longint unsigned addr, int unsigned beats);
    int unsigned n;
    int unsigned to_page;
    int unsigned b;
    n = 0;
    while (beats > 0) begin
      to_page = (4096 - int'(addr % 4096)) / BPB;
      b = beats;
      if (to_page < b) b = to_page;
      if (b > 256) b = 256;
      addr += longint'(b) * BPB;
      beats -= b;
      n++;
    end
    return n;
  endfunction

  // Error pages: a 4 KiB page answers with an error when its hash selects it.
  function automatic bit err_page(longint unsigned addr, bit en);
    longint unsigned p;
    p = addr >> 12;
    p = (p ^ (p >> 7)) * 64'h9E37_79B9_7F4A_7C15;
    return en && ((p >> 40) % 13 == 0);
  endfunction

  function automatic logic [1:0] err_resp(longint unsigned addr);
    return ((addr >> 12) % 2 == 0) ? idn_pkg::IDN_AXI_SLVERR : idn_pkg::IDN_AXI_DECERR;
  endfunction

  // Fill pattern of memory never written.
  function automatic logic [7:0] fill_byte(longint unsigned a);
    longint unsigned h;
    h = (a * 64'hD6E8_FEB8_6659_FD93) ^ (a >> 13);
    return h[47:40];
  endfunction

  `include "tb_axi_mem.svh"
  `include "tb_axi_rd_client.svh"
  `include "tb_axi_wr_client.svh"
endpackage
