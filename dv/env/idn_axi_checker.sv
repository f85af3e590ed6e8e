// idn_axi_checker: AXI4 protocol checker on the block's master port (host clock), from the
// interface chapter of the specification and the AXI4 rules. Concurrent assertions: valid
// held and payload stable until ready on all five channels, INCR bursts of the full bus
// width, bus-aligned addresses, no burst across 4 KiB, at most 256 beats. Procedural checks
// (immediate assertions on tracked state): no ID reused while outstanding, at most
// AXI_MAX_RD reads and AXI_MAX_WR writes outstanding, WLAST exactly on the last beat of
// each burst (write data taken in AW order, data may lead its address).
module idn_axi_checker
  import idn_env_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input axi_req_t req,
    input axi_rsp_t rsp
);
  localparam int unsigned NID = 1 << CFG.AXI_IDW;
  localparam int unsigned SIZE = $clog2(CFG.AXI_DW / 8);
  localparam int unsigned PAGE4K = 4096;

  function automatic bit crosses_4k(axi_ax_t a);
    longint unsigned first;
    longint unsigned last;
    first = longint'(a.addr);
    last  = first + (longint'(a.len) + 1) * (longint'(1) << a.size) - 1;
    return (first / PAGE4K) != (last / PAGE4K);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Handshake stability
  // ---------------------------------------------------------------------------------------
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req.aw_valid && !rsp.aw_ready |=> req.aw_valid && $stable(
      req.aw
  ))
  else $error("AXI: AW dropped or changed before AWREADY");
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req.w_valid && !rsp.w_ready |=> req.w_valid && $stable(
      req.w
  ))
  else $error("AXI: W dropped or changed before WREADY");
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req.ar_valid && !rsp.ar_ready |=> req.ar_valid && $stable(
      req.ar
  ))
  else $error("AXI: AR dropped or changed before ARREADY");
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp.r_valid && !req.r_ready |=> rsp.r_valid && $stable(
      rsp.r
  ))
  else $error("AXI: R dropped or changed before RREADY (memory model)");
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp.b_valid && !req.b_ready |=> rsp.b_valid && $stable(
      rsp.b
  ))
  else $error("AXI: B dropped or changed before BREADY (memory model)");

  // ---------------------------------------------------------------------------------------
  // Burst attributes
  // ---------------------------------------------------------------------------------------
  a_aw_incr :
  assert property (@(posedge clk) disable iff (!rst_n)
    req.aw_valid |-> req.aw.burst == idn_pkg::IDN_AXI_INCR && req.aw.size == SIZE)
  else
    $error(
        "AXI: AW burst %0d size %0d, INCR of the full width required", req.aw.burst, req.aw.size
    );
  a_ar_incr :
  assert property (@(posedge clk) disable iff (!rst_n)
    req.ar_valid |-> req.ar.burst == idn_pkg::IDN_AXI_INCR && req.ar.size == SIZE)
  else
    $error(
        "AXI: AR burst %0d size %0d, INCR of the full width required", req.ar.burst, req.ar.size
    );
  a_aw_align :
  assert property (@(posedge clk) disable iff (!rst_n)
    req.aw_valid |-> (req.aw.addr % (CFG.AXI_DW / 8)) == 0)
  else $error("AXI: AW address %h not bus aligned", req.aw.addr);
  a_ar_align :
  assert property (@(posedge clk) disable iff (!rst_n)
    req.ar_valid |-> (req.ar.addr % (CFG.AXI_DW / 8)) == 0)
  else $error("AXI: AR address %h not bus aligned", req.ar.addr);
  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n) req.aw_valid |-> !crosses_4k(req.aw))
  else $error("AXI: AW burst at %h len %0d crosses 4 KiB", req.aw.addr, req.aw.len);
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n) req.ar_valid |-> !crosses_4k(req.ar))
  else $error("AXI: AR burst at %h len %0d crosses 4 KiB", req.ar.addr, req.ar.len);

  // ---------------------------------------------------------------------------------------
  // Outstanding transactions, unique IDs, WLAST
  // ---------------------------------------------------------------------------------------
  bit          rd_busy [NID];
  bit          wr_busy [NID];
  int unsigned n_rd;
  int unsigned n_wr;
  int unsigned aw_len_q[  $];
  int unsigned w_beat;
  int unsigned w_done_q[  $];  // W bursts completed before their AW

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (rd_busy[i]) rd_busy[i] = 0;
      foreach (wr_busy[i]) wr_busy[i] = 0;
      n_rd = 0;
      n_wr = 0;
      aw_len_q.delete();
      w_beat = 0;
      w_done_q.delete();
    end else begin
      if (rsp.r_valid && req.r_ready && rsp.r.last) begin
        a_r_id :
        assert (rd_busy[rsp.r.id])
        else $error("AXI: R with ID %0d that is not outstanding", rsp.r.id);
        rd_busy[rsp.r.id] = 0;
        n_rd--;
      end
      if (rsp.b_valid && req.b_ready) begin
        a_b_id :
        assert (wr_busy[rsp.b.id])
        else $error("AXI: B with ID %0d that is not outstanding", rsp.b.id);
        wr_busy[rsp.b.id] = 0;
        n_wr--;
      end
      if (req.ar_valid && rsp.ar_ready) begin
        a_ar_uid :
        assert (!rd_busy[req.ar.id])
        else $error("AXI: read ID %0d reused while outstanding", req.ar.id);
        rd_busy[req.ar.id] = 1;
        n_rd++;
        a_rd_max :
        assert (n_rd <= CFG.AXI_MAX_RD)
        else $error("AXI: %0d reads outstanding, limit %0d", n_rd, CFG.AXI_MAX_RD);
      end
      if (req.aw_valid && rsp.aw_ready) begin
        a_aw_uid :
        assert (!wr_busy[req.aw.id])
        else $error("AXI: write ID %0d reused while outstanding", req.aw.id);
        wr_busy[req.aw.id] = 1;
        n_wr++;
        a_wr_max :
        assert (n_wr <= CFG.AXI_MAX_WR)
        else $error("AXI: %0d writes outstanding, limit %0d", n_wr, CFG.AXI_MAX_WR);
        if (w_done_q.size() != 0) begin
          a_wlen :
          assert (w_done_q[0] == int'(req.aw.len) + 1)
          else
            $error(
                "AXI: %0d data beats sent ahead of an AW of %0d beats", w_done_q[0], req.aw.len + 1
            );
          void'(w_done_q.pop_front());
        end else begin
          aw_len_q.push_back(int'(req.aw.len));
        end
      end
      if (req.w_valid && rsp.w_ready) begin
        w_beat++;
        if (aw_len_q.size() != 0) begin
          // The address of this burst is known: WLAST exactly on its last beat.
          a_wlast :
          assert (req.w.last == (w_beat == aw_len_q[0] + 1))
          else
            $error(
                "AXI: WLAST %0d on beat %0d of a %0d-beat burst",
                req.w.last,
                w_beat,
                aw_len_q[0] + 1
            );
          if (req.w.last || w_beat == aw_len_q[0] + 1) begin
            void'(aw_len_q.pop_front());
            w_beat = 0;
          end
        end else if (req.w.last) begin
          // Data ahead of its address: checked when the AW arrives.
          w_done_q.push_back(w_beat);
          w_beat = 0;
        end
      end
    end
  end
endmodule
