// xprog_eng_model: the XOR engine as the cluster sees it: stream 0, the front end's context
//   read port behind the selector, and the read-out stream.
// Function: takes stream-0 words with random ready and an optional stall window; takes
//   context reads with random ready; sends each read-out taken, one at a time and in the
//   order the reads were taken (XOR engine chapter, Sweeps), as CW beats in context order
//   with last on the final one, or one beat with poison and last for a context poisoned at
//   the read; beats have random gaps and are held until taken.
class xprog_eng_model;
  virtual idn_xprog_if vif;
  xprog_sb             sb;
  int unsigned         s0_bp;
  int unsigned         rd_bp;
  int unsigned         ro_gap;
  bit                  s0_stall;
  bit                  beat_on;

  function new(virtual idn_xprog_if vif, xprog_sb sb);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        beat_on        = 1'b0;
        vif.xsw0_ready = 1'b0;
        vif.fe_ready   = 1'b0;
        vif.ro_valid   = 1'b0;
        vif.ro         = '0;
        vif.ro_data    = '0;
      end else begin
        vif.xsw0_ready = !s0_stall && ($urandom_range(99) >= s0_bp);
        vif.fe_ready   = ($urandom_range(99) >= rd_bp);
        if (!beat_on && (sb.sweep_q.size() != 0) && ($urandom_range(99) >= ro_gap)) begin
          xprog_sweep s;
          s             = sb.sweeps[sb.sweep_q[0]];
          beat_on       = 1'b1;
          vif.ro.sect   = idn_sect_t'(s.sent / DATA_WORDS);
          vif.ro.word   = (IDN_BWORD_W)'(s.sent % DATA_WORDS);
          vif.ro.last   = (s.sent + 1 == s.beats());
          vif.ro.poison = s.poison;
          vif.ro_data   = s.word(s.sent);
        end
        vif.ro_valid = beat_on;
      end
      #3;
      if (vif.rst_n && beat_on && vif.ro_ready) beat_on = 1'b0;
    end
  endtask
endclass
