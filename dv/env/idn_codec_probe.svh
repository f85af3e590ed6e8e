// idn_codec_probe: records, per buffer slot, the core cycle at which the codec accepted a
// decode job and the cycle of the sector result for that slot. The testbench top feeds it
// from the decode-job and sector-result handshakes of the codec inside idn_top (the unit
// boundary of the interface chapter); the codec latency measurement reads it.
class idn_codec_probe;
  static longint job_cyc[int];
  static longint lat[$];  // result cycle minus job cycle, in result order
  static int unsigned lat_slot[$];
  static int unsigned n_job, n_res;
  static string last_jobs[$];

  static function void job(int unsigned slot, longint cyc, string what = "");
    job_cyc[slot] = cyc;
    n_job++;
    last_jobs.push_back(what);
    if (last_jobs.size() > 8) void'(last_jobs.pop_front());
  endfunction

  static function void res(int unsigned slot, longint cyc);
    n_res++;
    if (!job_cyc.exists(slot)) return;
    lat.push_back(cyc - job_cyc[slot]);
    lat_slot.push_back(slot);
    job_cyc.delete(slot);
  endfunction
endclass
