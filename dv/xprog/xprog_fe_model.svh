// xprog_fe_model: the front end's ports of the DMA: scatter-list lookups, aborts and the
//   command-acceptance snoop.
// Function: answers each lookup with the tag's scatter list and XOR control SGL_LAT cycles
//   after the request (random ready); drives abort pulses asked by the test and the
//   directed abort triggers of the programs (abort_e), evaluated one time unit after the
//   falling edge so that they can meet a handshake of the same cycle: a fetch accepted, the
//   first AXI read of the program taken, its context read taken; and acceptance pulses.
class xprog_fe_model;
  typedef struct {
    idn_sgl_t        sgl;
    longint unsigned due;
  } rsp_t;

  virtual idn_xprog_if vif;
  xprog_sb             sb;
  int unsigned         bp;
  idn_sgl_t            sgl_of[int];
  rsp_t                rsps        [$];
  idn_tag_t            abort_q     [$];
  idn_tag_t            accept_q    [$];
  int                  armed       [$];  // programs with a directed abort still to fire

  function new(virtual idn_xprog_if vif, xprog_sb sb);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  function void flush();
    rsps.delete();
    abort_q.delete();
    accept_q.delete();
    armed.delete();
  endfunction

  // Is the directed abort of program p due in this cycle (ports as driven for this cycle)?
  function bit due(int p);
    xprog_prog_rec r;
    r = sb.progs[p];
    if (r.closed || r.aborted) return 1'b0;
    case (r.abort_at)
      A_ACCEPT: return vif.prog_fetch_valid && vif.prog_fetch_ready && (sb.pres_prog == p);
      A_TAKE: begin
        if (!r.accepted) return 1'b0;
        if (r.kind == K_PAR) return vif.rs_valid[1] && vif.rs_ready[1];
        return vif.rd_req_valid && vif.rd_req_ready && sb.unit_owner.exists(
            vif.rd_req.addr / WB
        ) && (sb.unit_owner[vif.rd_req.addr/WB] / 64 == p);
      end
      A_MID: return r.accepted && (r.nwr >= r.abort_n);
      A_LAST: return r.accepted && (r.nwr == r.total_words());
      default: return 1'b0;
    endcase
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        flush();
        vif.sgl_ready     = 1'b0;
        vif.sgl_rsp_valid = 1'b0;
        vif.sgl           = 'x;
      end else begin
        vif.sgl_ready = ($urandom_range(99) >= bp);
        if ((rsps.size() != 0) && (rsps[0].due <= vif.cycle)) begin
          vif.sgl_rsp_valid = 1'b1;
          vif.sgl           = rsps[0].sgl;
          void'(rsps.pop_front());
        end else begin
          vif.sgl_rsp_valid = 1'b0;
          vif.sgl           = 'x;
        end
      end
      #1;
      vif.abort_valid = 1'b0;
      vif.cmd_valid   = 1'b0;
      if (vif.rst_n) begin
        foreach (armed[i]) begin
          if (due(armed[i])) begin
            vif.abort_valid = 1'b1;
            vif.abort_tag   = sb.progs[armed[i]].f.tag;
            sb.log($sformatf(
                   "directed abort (%s) of %s",
                   abort_name(
                       sb.progs[armed[i]].abort_at
                   ),
                   sb.progs[armed[i]].name()
                   ));
            armed.delete(i);
            break;
          end
        end
        if (!vif.abort_valid && abort_q.size() != 0) begin
          vif.abort_valid = 1'b1;
          vif.abort_tag   = abort_q.pop_front();
        end else if (accept_q.size() != 0) begin
          vif.cmd_valid = 1'b1;
          vif.cmd_tag   = accept_q.pop_front();
        end
      end
      #2;
      if (vif.rst_n && vif.sgl_valid && vif.sgl_ready) begin
        rsp_t r;
        if (!sgl_of.exists(vif.sgl_tag))
          sb.fail($sformatf("lookup of unused tag %0d", vif.sgl_tag));
        r.sgl = sgl_of.exists(vif.sgl_tag) ? sgl_of[vif.sgl_tag] : '0;
        r.due = vif.cycle + SGL_LAT;
        rsps.push_back(r);
      end
    end
  endtask

  task abort(idn_tag_t tag);
    abort_q.push_back(tag);
    while (!(abort_q.size() == 0)) @(negedge vif.clk);
    @(negedge vif.clk);
  endtask

  task accept(idn_tag_t tag);
    accept_q.push_back(tag);
    while (!(accept_q.size() == 0)) @(negedge vif.clk);
    @(negedge vif.clk);
  endtask
endclass
