// idn_unit_probe: records events on unit boundaries inside the top that the end-to-end
// checks cannot see at the block's ports: every decode job the codec accepts and every
// sector result (tag, dense sector index, result, corrected bits, core cycle), every
// operation the scheduler hands to a channel and every channel event (kind, channel, die,
// tags, cycle), and per codec lane the decode units streamed and the cycles the lane had
// work. The testbench top feeds it from the handshakes of the interface chapter and the
// lanes' job queues; tests read it (a t+1 sector never has a clean or corrected result; a
// suspend and a die timeout in the same cycle; abort points; the lane rate) and clear it.
// Decode jobs carry their t and slot; the solvers and Chien engines of the codec's back half
// report each sector they take and release (engine kind and index, tag, sector, slot, t), so
// a test sees which t are in flight in them at once and that a sector's result comes from
// the job of its slot. Encode jobs carry tag, sector, t and address tag (copyback re-encode).
class idn_unit_probe;
  typedef struct {
    int unsigned tag;
    int unsigned sect;
    idn_sres_e   res;
    int unsigned cbits;
    longint      cyc;
    int unsigned t;      // decode jobs: strength of the job
    int unsigned slot;   // decode jobs: buffer slot
  } sres_t;
  // A sector in a back-half engine: kind 0 key equation solver, 1 Chien engine.
  typedef struct {
    int unsigned kind;
    int unsigned idx;
    int unsigned tag;
    int unsigned sect;
    int unsigned slot;
    int unsigned t;
    longint      cyc_in;
    longint      cyc_out;  // -1 while in flight
  } bjob_t;
  typedef struct {
    int unsigned ch;
    int unsigned what;   // 0 op taken by the channel, 1 channel event, 2 command accepted by
                         // the scheduler, 3 op offered to the channel (first cycle of valid)
    bit          cache;  // op: cache read or cache program
    int unsigned kind;   // idn_nop_e of an op, idn_ev_e of an event
    int unsigned ldie;
    int unsigned tag0;
    int unsigned tag1;
    longint      cyc;
  } chev_t;

  static sres_t sres[$];
  static sres_t djob[$];  // decode jobs accepted by the codec (res unused)
  static chev_t chev[$];
  static int unsigned max_keep = 20000;

  static function void put_sres(int unsigned tag, int unsigned sect, idn_sres_e res,
                                int unsigned cbits, longint cyc);
    sres_t s;
    s.tag   = tag;
    s.sect  = sect;
    s.res   = res;
    s.cbits = cbits;
    s.cyc   = cyc;
    sres.push_back(s);
    if (sres.size() > max_keep) void'(sres.pop_front());
  endfunction

  static function void put_djob(int unsigned tag, int unsigned sect, longint cyc,
                                int unsigned t = 0, int unsigned slot = 0);
    sres_t s;
    s.tag   = tag;
    s.sect  = sect;
    s.res   = IDN_SR_CLEAN;
    s.cbits = 0;
    s.cyc   = cyc;
    s.t     = t;
    s.slot  = slot;
    djob.push_back(s);
    if (djob.size() > max_keep) void'(djob.pop_front());
  endfunction

  static function int unsigned n_djob(int unsigned tag, longint from);
    int unsigned n = 0;
    foreach (djob[i]) if (djob[i].tag == tag && djob[i].cyc >= from) n++;
    return n;
  endfunction

  static function void put_chev(int unsigned ch, int unsigned what, int unsigned kind,
                                int unsigned ldie, int unsigned tag0, int unsigned tag1,
                                longint cyc, bit cache = 0);
    chev_t e;
    e.cache = cache;
    e.ch = ch;
    e.what = what;
    e.kind = kind;
    e.ldie = ldie;
    e.tag0 = tag0;
    e.tag1 = tag1;
    e.cyc = cyc;
    chev.push_back(e);
    if (chev.size() > max_keep) void'(chev.pop_front());
  endfunction

  // Back-half engines. bjob holds every sector taken (in order of taking); binfl the ones in
  // flight per engine kind (index into bjob by slot). After each cycle's takes and releases
  // (bcycle), the distinct t in flight per kind and over both kinds are counted: bmix[k] are
  // the cycles with two or more distinct t in flight in kind k (k = 2: solvers and Chien
  // engines together), bmix_ex[k] one such moment (tag/t pairs) for the report.
  static bjob_t bjob[$];
  static int unsigned binfl[2][int];  // kind -> slot -> bjob index
  static longint bmix[3];
  static string bmix_ex[3];
  static int unsigned n_bjob_err;

  static function void bjob_take(int unsigned kind, int unsigned idx, int unsigned tag,
                                 int unsigned sect, int unsigned slot, int unsigned t, longint cyc);
    bjob_t b;
    b.kind = kind;
    b.idx = idx;
    b.tag = tag;
    b.sect = sect;
    b.slot = slot;
    b.t = t;
    b.cyc_in = cyc;
    b.cyc_out = -1;
    if (binfl[kind].exists(slot)) n_bjob_err++;  // a slot twice in one kind of engine
    bjob.push_back(b);
    binfl[kind][slot] = bjob.size() - 1;
  endfunction

  static function void bjob_release(int unsigned kind, int unsigned slot, longint cyc);
    if (!binfl[kind].exists(slot)) begin
      n_bjob_err++;  // a release without a take
      return;
    end
    bjob[binfl[kind][slot]].cyc_out = cyc;
    binfl[kind].delete(slot);
  endfunction

  static function void bcycle(longint cyc);
    int unsigned seen[3][int];
    for (int k = 0; k < 2; k++)
    foreach (binfl[k][s]) begin
      seen[k][bjob[binfl[k][s]].t] = 1;
      seen[2][bjob[binfl[k][s]].t] = 1;
    end
    for (int k = 0; k < 3; k++) begin
      if (seen[k].size() < 2) continue;
      bmix[k]++;
      if (bmix_ex[k] == "") begin
        string x = $sformatf("cycle %0d:", cyc);
        for (int q = 0; q < 2; q++) begin
          if (k != 2 && q != k) continue;
          foreach (binfl[q][s])
          x = {
            x,
            $sformatf(
                " %s%0d tag %0d sect %0d t %0d",
                q ? "chien" : "kes",
                bjob[binfl[q][s]].idx,
                bjob[binfl[q][s]].tag,
                bjob[binfl[q][s]].sect,
                bjob[binfl[q][s]].t
            )
          };
        end
        bmix_ex[k] = x;
      end
    end
  endfunction

  // Reset: nothing stays in flight.
  static function void breset();
    for (int k = 0; k < 2; k++) binfl[k].delete();
  endfunction

  static function void bclear();
    bjob.delete();
    for (int k = 0; k < 2; k++) binfl[k].delete();
    for (int k = 0; k < 3; k++) begin
      bmix[k] = 0;
      bmix_ex[k] = "";
    end
    n_bjob_err = 0;
  endfunction

  // Codec lanes: per lane, decode units taken (LANE_W bits each) and the cycles counted while
  // the lane has a decode job queued or a decode unit in its unit stage, from the first unit
  // after the lane last ran out of work (lane_run). Cleared by lane_clear.
  localparam int unsigned MAX_LANES = 8;
  static longint lane_units[MAX_LANES];
  static longint lane_cyc[MAX_LANES];
  static bit lane_run[MAX_LANES];

  // A cycle counts only while the lane has work in that cycle: the cycle after the lane's
  // last unit, with no job left, ends the run and is not counted.
  static function void lane_cycle(int unsigned l, bit has_job, bit take);
    if (take) lane_run[l] = 1;
    else if (!has_job) lane_run[l] = 0;
    if (lane_run[l]) lane_cyc[l]++;
    if (take) lane_units[l]++;
  endfunction

  static function void lane_clear();
    for (int l = 0; l < MAX_LANES; l++) begin
      lane_units[l] = 0;
      lane_cyc[l]   = 0;
      lane_run[l]   = 0;
    end
  endfunction

  // Encode jobs accepted by the codec (program fetches and copyback re-encodes): tag, dense
  // sector, t, the address tag written into the metadata, slot and core cycle.
  typedef struct {
    int unsigned tag;
    int unsigned sect;
    int unsigned t;
    logic [31:0] atag;
    int unsigned slot;
    longint      cyc;
  } ejob_t;
  static ejob_t ejob[$];

  static function void put_ejob(int unsigned tag, int unsigned sect, int unsigned t,
                                logic [31:0] atag, int unsigned slot, longint cyc);
    ejob_t e;
    e.tag  = tag;
    e.sect = sect;
    e.t    = t;
    e.atag = atag;
    e.slot = slot;
    e.cyc  = cyc;
    ejob.push_back(e);
    if (ejob.size() > max_keep) void'(ejob.pop_front());
  endfunction

  // Encode jobs of a tag from a core cycle on.
  static function void ejobs(int unsigned tag, longint from, ref ejob_t q[$]);
    q.delete();
    foreach (ejob[i]) if (ejob[i].tag == tag && ejob[i].cyc >= from) q.push_back(ejob[i]);
  endfunction

  // Sector results of a tag between two core cycles.
  static function void results(int unsigned tag, longint from, longint to, ref sres_t q[$]);
    q.delete();
    foreach (sres[i])
    if (sres[i].tag == tag && sres[i].cyc >= from && sres[i].cyc <= to) q.push_back(sres[i]);
  endfunction
endclass
