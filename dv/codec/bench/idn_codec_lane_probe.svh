// idn_codec_lane_probe: per lane, the cycles of the decode job events on the lane's job queue
// and unit stream, fed by the bench top from the lane's handshakes: a decode job taken into
// the lane's job queue (push), its first unit and its last unit taken by the lane's
// section input. The events of one lane come in job order, so entry k of each queue belongs
// to the lane's k-th decode job. Cleared by clear().
class idn_codec_lane_probe;
  static longint push_cyc [NL][$];
  static longint first_cyc[NL][$];
  static longint last_cyc [NL][$];

  static function void clear();
    for (int l = 0; l < NL; l++) begin
      push_cyc[l].delete();
      first_cyc[l].delete();
      last_cyc[l].delete();
    end
  endfunction

  static function void event_at(int unsigned l, bit push, bit first, bit last, longint cyc);
    if (push) push_cyc[l].push_back(cyc);
    if (first) first_cyc[l].push_back(cyc);
    if (last) last_cyc[l].push_back(cyc);
  endfunction

  static function int unsigned n_first();
    int unsigned n;
    n = 0;
    for (int l = 0; l < NL; l++) n += first_cyc[l].size();
    return n;
  endfunction
endclass
