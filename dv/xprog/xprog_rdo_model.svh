// xprog_rdo_model: the XOR read-out unit as requester 0 of the context read selector.
// Function: presents context reads of random contexts, each held until taken, with a random
//   pause between them, and at most max_out taken and not yet read out (one, as the unit
//   runs its read-outs; more to fill the selector's owner FIFO in xprog_rdsel); takes its
//   read-out beats with random ready and checks each against the image of its own reads,
//   in the order they were taken.
class xprog_rdo_model;
  virtual idn_xprog_if vif;
  xprog_sb sb;
  int unsigned rate;  // percent of idle cycles that start a read (0: none)
  int unsigned bp;
  int unsigned max_out;
  int n_reads;
  int n_beats;
  bit on;
  int taken;  // reads taken, their records not yet looked up
  int sids[$];  // reads taken, not yet read out, in order
  logic [1:0] ctx;
  int beat;

  function new(virtual idn_xprog_if vif, xprog_sb sb);
    this.vif = vif;
    this.sb  = sb;
    max_out  = 1;
  endfunction

  function bit busy();
    return on || (taken != 0) || (sids.size() != 0);
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        on    = 1'b0;
        taken = 0;
        sids.delete();
        beat              = 0;
        vif.rs_valid[0]   = 1'b0;
        vif.rs_ctx[0]     = '0;
        vif.ro_ready_r[0] = 1'b0;
      end else begin
        // The scoreboard records a read in the sample after the one that saw it taken: the
        // requester's reads are the newest of its queue there.
        if (taken != 0) begin
          int n;
          n = sb.req_q[0].size();
          for (int i = n - taken; i < n; i++) sids.push_back(sb.req_q[0][i]);
          taken = 0;
        end
        if (!on && (sids.size() < max_out) && (rate != 0) && ($urandom_range(99) < rate)) begin
          on  = 1'b1;
          ctx = 2'($urandom_range(NCTX - 1));
        end
        vif.rs_valid[0]   = on;
        vif.rs_ctx[0]     = ctx;
        vif.ro_ready_r[0] = ($urandom_range(99) >= bp);
      end
      #3;
      if (vif.rst_n) begin
        if (on && vif.rs_ready[0]) begin
          on = 1'b0;
          taken++;
          n_reads++;
        end
        if (vif.ro_valid_r[0] && vif.ro_ready_r[0]) begin
          if (sids.size() == 0) begin
            sb.fail("read-out unit: a beat with none of its reads outstanding");
          end else begin
            xprog_sweep s;
            s = sb.sweeps[sids[0]];
            n_beats++;
            if (vif.ro_data !== s.word(beat) || vif.ro.last != (beat + 1 == s.beats())) begin
              sb.fail($sformatf(
                      "read-out unit: beat %0d of its read %0d is not its context's", beat, sids[0]
                      ));
            end
            beat++;
            if (vif.ro.last) begin
              void'(sids.pop_front());
              beat = 0;
            end
          end
        end
      end
    end
  endtask
endclass
