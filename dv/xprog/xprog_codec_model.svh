// xprog_codec_model: the codec's encode job input and encode done output.
// Function: random ready on encode jobs; each accepted job returns its idn_enc_done_t (slot,
//   tag, sect) after a random delay, in any order, held until the DMA takes it. hold_done
//   keeps every done back (directed aborts after a program's last word).
class xprog_codec_model;
  typedef struct {
    idn_pkg::idn_enc_done_t d;
    longint unsigned        due;
  } job_t;

  virtual idn_xprog_if vif;
  xprog_sb             sb;
  int unsigned         bp;
  int unsigned         done_bp;
  int unsigned         lat_min;
  int unsigned         lat_max;
  bit                  hold_done;
  job_t                jobs      [$];
  bit                  done_on;
  int                  done_idx;

  function new(virtual idn_xprog_if vif, xprog_sb sb);
    this.vif = vif;
    this.sb  = sb;
    lat_min  = 5;
    lat_max  = 80;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        jobs.delete();
        done_on            = 1'b0;
        vif.enc_job_ready  = 1'b0;
        vif.enc_done_valid = 1'b0;
        vif.enc_done       = 'x;
      end else begin
        vif.enc_job_ready = ($urandom_range(99) >= bp);
        if (!done_on && !hold_done && ($urandom_range(99) >= done_bp)) begin
          int cand[$];
          foreach (jobs[i]) if (jobs[i].due <= vif.cycle) cand.push_back(i);
          if (cand.size() != 0) begin
            done_idx = cand[$urandom_range(cand.size()-1)];
            done_on  = 1'b1;
          end
        end
        vif.enc_done_valid = done_on;
        vif.enc_done       = done_on ? jobs[done_idx].d : 'x;
      end
      #3;
      if (vif.rst_n) begin
        if (vif.enc_job_valid && vif.enc_job_ready) begin
          job_t j;
          j.d.slot = vif.enc_job.slot;
          j.d.tag  = vif.enc_job.tag;
          j.d.sect = vif.enc_job.sect;
          j.due    = vif.cycle + $urandom_range(lat_max, lat_min);
          jobs.push_back(j);
        end
        if (done_on && vif.enc_done_ready) begin
          jobs.delete(done_idx);
          done_on = 1'b0;
        end
      end
    end
  endtask
endclass
