// dma_codec_model: the codec's encode job input and encode done output.
// Function: random ready on encode jobs; each accepted job returns its idn_enc_done_t
//   (slot, tag, sect) after a random delay, in any order, held until the DMA takes it.
class dma_codec_model;
  typedef struct {
    idn_pkg::idn_enc_done_t d;
    longint unsigned        due;
  } job_t;

  virtual idn_dma_if                   vif;
  dma_sb                               sb;
  dma_hs_chk #(idn_pkg::idn_enc_job_t) chk;
  int unsigned                         bp;
  int unsigned                         done_bp;
  int unsigned                         lat_min;
  int unsigned                         lat_max;
  job_t                                jobs     [$];
  bit                                  done_on;
  int                                  done_idx;
  int                                  n_jobs;

  function new(virtual idn_dma_if vif, dma_sb sb);
    this.vif = vif;
    this.sb  = sb;
    chk      = new(sb, "enc_job");
    lat_min  = 5;
    lat_max  = 80;
  endfunction

  function void flush();
    jobs.delete();
    done_on = 1'b0;
    chk.reset();
  endfunction

  task run();
    forever begin
      bit dr;
      @(posedge vif.clk);
      dr = vif.enc_done_ready;
      if (!vif.rst_n) begin
        flush();
      end else begin
        // Phase 0: encode jobs, before the buffer writes of the same edge are reported.
        chk.step(vif.enc_job_valid, vif.enc_job_ready, vif.enc_job, vif.cycle);
        if (vif.enc_job_valid && vif.enc_job_ready) begin
          job_t j;
          sb.enc_job(vif.enc_job, vif.cycle, chk.pres_cycle);
          j.d.slot = vif.enc_job.slot;
          j.d.tag  = vif.enc_job.tag;
          j.d.sect = vif.enc_job.sect;
          j.due    = vif.cycle + $urandom_range(lat_max, lat_min);
          if ((sb.fault == 3) && (++n_jobs == 5)) j.due = '1;
          jobs.push_back(j);
        end
        // Phase 1: encode done.
        #1;
        if (done_on && dr) begin
          sb.enc_done(jobs[done_idx].d, vif.cycle);
          jobs.delete(done_idx);
          done_on = 1'b0;
        end
      end
      @(negedge vif.clk);
      vif.enc_job_ready = vif.rst_n && ($urandom_range(99) >= bp);
      if (vif.rst_n && !done_on && ($urandom_range(99) >= done_bp)) begin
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
  endtask
endclass
