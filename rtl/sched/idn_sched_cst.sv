// idn_sched_cst: command store of the die scheduler.
// Function: an idn_ram_tp of NUM_TAGS commands indexed by tag, written at acceptance with
//   the fields its readers use, and a head RAM of NUM_TAGS chain heads (a copyback's chain,
//   written at its grant), read together through one read port shared by three clients in
//   fixed priority: client 0 (the operation builder), then 1 (program fetches), then 2
//   (retry requests). The word read is returned as a command: the tag is its address, the
//   kind COPYBACK or zero, the retry policy zero.
// Latency: the data arrives one cycle after the grant (the grant is in the request cycle).
// Handshakes: a client holds its request until granted; writes are pulses.
module idn_sched_cst
  import idn_pkg::*;
#(
    parameter idn_cfg_t CFG = IDN_CFG_DATACENTER,
    localparam int unsigned NUM_DIES = CFG.NUM_CH * CFG.DIES_PER_CH
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // Commands accepted from the front end
    input  idn_cmd_t        cmd_i,
    input  logic            cmd_valid_i,
    // Chain head of a copyback at its grant
    input  logic            head_wr_i,
    input  idn_tag_t        head_tag_i,
    input  idn_slot_t       head_i,
    // Read port: client 0 first, then 1, then 2
    input  logic      [2:0] ram_req_i,
    input  idn_tag_t  [2:0] ram_tag_i,
    output logic      [2:0] ram_gnt_o,
    output idn_cmd_t        ram_data_o,
    output idn_slot_t       ram_head_o
);

  localparam int unsigned DW = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1;
  localparam int unsigned TW = $clog2(CFG.NUM_TAGS);

  // A stored command: the fields its readers use (the builder: sector mask and feature
  // bytes; program fetches: raw, die, block, page, sector mask, t; retries: raw, plane mask,
  // block, page, t), the die at the width of the configuration, and whether the command is
  // a copyback (retries: a copyback's re-read runs on its own chain). A copyback's word holds
  // its source; its destination is in its program entry. The tag is the address of its
  // word; the kind otherwise and the retry policy are not read from the store.
  typedef struct packed {
    logic                   cb;
    logic                   raw;
    logic [DW-1:0]          die;
    logic [1:0]             plane_mask;
    logic [IDN_BLOCK_W-1:0] block;
    logic [IDN_PAGE_W-1:0]  page;
    idn_smask_t             sect_mask;
    idn_t_t                 t;
    logic [7:0]             feat_addr;
    logic [IDN_FEAT_W-1:0]  feat_data;
  } st_cmd_t;

  logic    [TW-1:0] ram_addr;
  logic    [TW-1:0] ram_addr_q;  // address of the word on the read data
  st_cmd_t          st_wr;
  st_cmd_t          st_rd;

  always_comb begin
    ram_gnt_o[0] = ram_req_i[0];
    ram_gnt_o[1] = ram_req_i[1] && !ram_req_i[0];
    ram_gnt_o[2] = ram_req_i[2] && !ram_req_i[0] && !ram_req_i[1];
    ram_addr = ram_req_i[0] ? TW'(ram_tag_i[0]) :
               ram_req_i[1] ? TW'(ram_tag_i[1]) : TW'(ram_tag_i[2]);
  end

  always_comb begin
    st_wr.cb         = cmd_i.kind == IDN_NOP_COPYBACK;
    st_wr.raw        = cmd_i.raw;
    st_wr.die        = DW'(cmd_i.die);
    st_wr.plane_mask = cmd_i.plane_mask;
    st_wr.block      = cmd_i.block;
    st_wr.page       = cmd_i.page;
    st_wr.sect_mask  = cmd_i.sect_mask;
    st_wr.t          = cmd_i.t;
    st_wr.feat_addr  = cmd_i.feat_addr;
    st_wr.feat_data  = cmd_i.feat_data;
  end

  idn_ram_tp #(
      .WIDTH($bits(st_cmd_t)),
      .DEPTH(CFG.NUM_TAGS)
  ) u_cmd_store (
      .clk_i    (clk_i),
      .wr_en_i  (cmd_valid_i),
      .wr_addr_i(TW'(cmd_i.tag)),
      .wr_data_i(st_wr),
      .rd_en_i  (ram_req_i != '0),
      .rd_addr_i(ram_addr),
      .rd_data_o(st_rd)
  );

  // The read address selects the tag of the word read (it indexes the store, so it is
  // reset although only used with read data).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_addr_q <= '0;
    end else if (ram_req_i != '0) begin
      ram_addr_q <= ram_addr;
    end
  end

  // The command read, as its readers see it: kind COPYBACK or zero, retry policy zero.
  always_comb begin
    ram_data_o            = '0;
    ram_data_o.kind       = st_rd.cb ? IDN_NOP_COPYBACK : idn_nop_e'(0);
    ram_data_o.tag        = idn_tag_t'(ram_addr_q);
    ram_data_o.raw        = st_rd.raw;
    ram_data_o.die        = IDN_DIE_W'(st_rd.die);
    ram_data_o.plane_mask = st_rd.plane_mask;
    ram_data_o.block      = st_rd.block;
    ram_data_o.page       = st_rd.page;
    ram_data_o.sect_mask  = st_rd.sect_mask;
    ram_data_o.t          = st_rd.t;
    ram_data_o.feat_addr  = st_rd.feat_addr;
    ram_data_o.feat_data  = st_rd.feat_data;
  end

  // Head RAM: the chain of each copyback, written at its grant and read with the command
  // store (same address and enable), so its word arrives with the command's.
  idn_ram_tp #(
      .WIDTH(IDN_SLOT_W),
      .DEPTH(CFG.NUM_TAGS)
  ) u_cb_head (
      .clk_i    (clk_i),
      .wr_en_i  (head_wr_i),
      .wr_addr_i(TW'(head_tag_i)),
      .wr_data_i(head_i),
      .rd_en_i  (ram_req_i != '0),
      .rd_addr_i(ram_addr),
      .rd_data_o(ram_head_o)
  );

  // The command's kind otherwise, retry policy and copyback destination are not stored;
  // tags are used at the width of NUM_TAGS (the assertions check the upper bits are zero).
  logic unused;
  assign unused = ^{cmd_i, head_tag_i};

`ifndef SYNTHESIS
  // The store is addressed by tag: every tag written or read is below NUM_TAGS.
  a_wr_tag_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i |-> (32'(cmd_i.tag) < CFG.NUM_TAGS));
  for (genvar k = 0; k < 3; k++) begin : g_sva_rd
    a_rd_tag_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_req_i[k] |-> (32'(ram_tag_i[k]) < CFG.NUM_TAGS));
  end
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ram_gnt_o));
`endif

endmodule
