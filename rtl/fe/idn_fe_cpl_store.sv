// idn_fe_cpl_store: completion store of the completion writer: entries by tag, ring lists.
// Function: a completion request (idn_cpl_req_t) is held in one register while the tag
//   table's meta RAM is read (ring, class, interrupt flag); the request then writes its
//   entry (entry_t: the request's fields with class and interrupt flag) by tag into the
//   entry RAM and links the tag at the tail of its ring's list (head, tail, next-tag
//   RAM). Storage is bounded by the tag count and a full ring holds only its own entries.
//   A pop takes a ring's head: the entry RAM is read at the head tag and, unless the list
//   had one entry, the head is reloaded from the next-tag RAM one cycle later (the ring is
//   not available meanwhile). A second read source reads the entry RAM by tag (rewrite of
//   a failed completion write).
// Latency: request accepted to linked 2 cycles; entry read data (entry_o) 1 cycle after
//   the read.
// Handshakes: cpl_req valid/ready; a request waits while its ring is popped or its head
//   reloaded. pop_i only for a ring with avail_o.
module idn_fe_cpl_store #(
    parameter  idn_pkg::idn_cfg_t CFG     = idn_pkg::IDN_CFG_DATACENTER,
    parameter  type               entry_t = logic,
    localparam int unsigned       NCQ     = CFG.NUM_CQ,
    localparam int unsigned       TW      = $clog2(CFG.NUM_TAGS),
    localparam int unsigned       META_W  = 5
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Completion requests (recovery engine)
    input  idn_pkg::idn_cpl_req_t                      cpl_req_i,
    input  logic                                       cpl_req_valid_i,
    output logic                                       cpl_req_ready_o,
    // Tag table meta RAM
    output logic                                       meta_rd_en_o,
    output idn_pkg::idn_tag_t                          meta_rd_tag_o,
    input  logic                  [META_W-1:0]         meta_rd_data_i,
    // Ring lists
    output logic                  [   NCQ-1:0]         avail_o,          // head entry can be popped
    output logic                  [   NCQ-1:0][TW-1:0] head_o,
    input  logic                                       pop_i,
    input  logic                  [       1:0]         pop_ring_i,
    // Entry RAM read: at the popped head, or by tag
    input  logic                                       rd_en_i,
    input  logic                                       rd_by_tag_i,      // address from rd_tag_i
    input  logic                  [    TW-1:0]         rd_tag_i,
    output entry_t                                     entry_o
);

  import idn_pkg::*;

  localparam int unsigned NT = CFG.NUM_TAGS;

  if ((NCQ != 4) || (NT < 2)) begin : g_check_cfg
    $fatal(1, "idn_fe_cpl_store: needs four rings and at least two tags");
  end

  typedef struct packed {
    logic [1:0] ring;
    logic [1:0] cls;
    logic       irq;
  } meta_t;

  if ($bits(meta_t) != META_W) begin : g_check_meta
    $fatal(1, "idn_fe_cpl_store: meta data width");
  end

  // ---------------------------------------------------------------------------------------
  // Acceptance: stage A1 holds the request while its meta data is read; it then writes the
  // entry RAM and links the tag into its ring's list.
  // ---------------------------------------------------------------------------------------
  logic                           a1_valid_q;
  logic                           a1_fresh_q;  // meta RAM data valid in this cycle
  idn_cpl_req_t                   a1_req_q;
  meta_t                          a1_meta_q;
  meta_t                          a1_meta;
  logic                           a1_push;
  entry_t                         a1_entry;

  // Per-ring lists
  logic         [NCQ-1:0]         lst_ne_q;  // list not empty
  logic         [NCQ-1:0][TW-1:0] lst_head_q;
  logic         [NCQ-1:0][TW-1:0] lst_tail_q;
  logic         [NCQ-1:0]         lst_hnext_q;  // head takes the next-RAM data in this cycle
  logic         [ TW-1:0]         nxt_rdata;

  assign a1_meta = a1_fresh_q ? meta_t'(meta_rd_data_i) : a1_meta_q;
  // A push waits while its ring is popped or its head is being reloaded.
  assign a1_push = a1_valid_q && !(pop_i && (pop_ring_i == a1_meta.ring)) &&
      !lst_hnext_q[a1_meta.ring];
  assign cpl_req_ready_o = !a1_valid_q || a1_push;
  assign meta_rd_en_o = cpl_req_valid_i && cpl_req_ready_o;
  assign meta_rd_tag_o = cpl_req_i.tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_valid_q <= 1'b0;
      a1_fresh_q <= 1'b0;
    end else begin
      if (cpl_req_ready_o) begin
        a1_valid_q <= cpl_req_valid_i;
      end
      a1_fresh_q <= meta_rd_en_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (meta_rd_en_o) begin
      a1_req_q <= cpl_req_i;
    end
    if (a1_fresh_q) begin
      a1_meta_q <= meta_t'(meta_rd_data_i);
    end
  end

  always_comb begin
    a1_entry             = '0;
    a1_entry.status      = a1_req_q.status;
    a1_entry.result      = a1_req_q.result;
    a1_entry.erased_mask = a1_req_q.erased_mask;
    a1_entry.tot_cbits   = a1_req_q.tot_cbits;
    a1_entry.max_cbits   = a1_req_q.max_cbits;
    a1_entry.retries     = a1_req_q.retries;
    a1_entry.cls         = a1_meta.cls;
    a1_entry.irq         = a1_meta.irq;
  end

  // ---------------------------------------------------------------------------------------
  // Entry RAM (by tag) and next-tag RAM of the lists
  // ---------------------------------------------------------------------------------------
  logic [$bits(entry_t)-1:0] ram_rdata;

  idn_ram_tp #(
      .WIDTH($bits(entry_t)),
      .DEPTH(NT)
  ) u_entry (
      .clk_i    (clk_i),
      .wr_en_i  (a1_push),
      .wr_addr_i(a1_req_q.tag[TW-1:0]),
      .wr_data_i(a1_entry),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_by_tag_i ? rd_tag_i : lst_head_q[pop_ring_i]),
      .rd_data_o(ram_rdata)
  );
  assign entry_o = entry_t'(ram_rdata);

  idn_ram_tp #(
      .WIDTH(TW),
      .DEPTH(NT)
  ) u_next (
      .clk_i    (clk_i),
      .wr_en_i  (a1_push && lst_ne_q[a1_meta.ring]),
      .wr_addr_i(lst_tail_q[a1_meta.ring]),
      .wr_data_i(a1_req_q.tag[TW-1:0]),
      .rd_en_i  (pop_i),
      .rd_addr_i(lst_head_q[pop_ring_i]),
      .rd_data_o(nxt_rdata)
  );

  logic [NCQ-1:0] lst_pop;  // the ring's head entry is taken
  logic [NCQ-1:0] lst_push;  // a tag joins the ring's list

  always_comb begin
    for (int unsigned r = 0; r < NCQ; r++) begin
      lst_pop[r]  = pop_i && (pop_ring_i == 2'(r));
      lst_push[r] = a1_push && (a1_meta.ring == 2'(r));
    end
  end

  // List updates. A pop of a one-entry list empties it; otherwise the head is reloaded
  // from the next-tag RAM in the following cycle (that ring is not served meanwhile).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lst_ne_q    <= '0;
      lst_head_q  <= '0;
      lst_tail_q  <= '0;
      lst_hnext_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NCQ; r++) begin
        lst_hnext_q[r] <= lst_pop[r] && (lst_head_q[r] != lst_tail_q[r]);
        if (lst_hnext_q[r]) begin
          lst_head_q[r] <= nxt_rdata;
        end
        if (lst_pop[r] && (lst_head_q[r] == lst_tail_q[r])) begin
          lst_ne_q[r] <= 1'b0;
        end
        if (lst_push[r]) begin
          lst_tail_q[r] <= a1_req_q.tag[TW-1:0];
          if (!lst_ne_q[r]) begin
            lst_ne_q[r]   <= 1'b1;
            lst_head_q[r] <= a1_req_q.tag[TW-1:0];
          end
        end
      end
    end
  end

  assign avail_o = lst_ne_q & ~lst_hnext_q;
  assign head_o  = lst_head_q;

`ifndef SYNTHESIS
  // The recovery engine holds a completion request until it is taken.
  a_cpl_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_req_valid_i && !cpl_req_ready_o |=> cpl_req_valid_i && $stable(
      cpl_req_i
  ));
  // Only an available head is popped, and never together with a read by tag.
  a_pop_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> avail_o[pop_ring_i]);
  a_pop_or_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pop_i && rd_by_tag_i));
  // A pop reads the entry RAM at the head.
  a_pop_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> rd_en_i);
`endif

endmodule
