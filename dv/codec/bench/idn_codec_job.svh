// idn_codec_job: one codec job of the bench with its expected outcome and its measured
// times (cycles of the bench interface).
class idn_codec_job;
  bit enc;  // encode job
  bit raw;  // raw decode job: reported CLEAN, slot untouched
  bit erased;  // zero count at or below the threshold: ERASED, never read by a lane
  bit aborted;  // its tag was aborted while it was in the codec: result still reported
  int unsigned slot;
  int unsigned tag;
  int unsigned sect;
  int unsigned t;
  int unsigned ch;  // decode channel port
  logic [31:0] atag;  // expected tag (decode) or tag to write (encode)
  int unsigned zero_cnt;
  int unsigned nerr;  // injected errors
  bit exp_ok;  // decode: CLEAN or CORRECTED with cbits = nerr expected
  bit exp_exact;  // decode: exactly exp_res expected
  idn_pkg::idn_sres_e exp_res;
  byte unsigned area[];  // expected area after the job (encoded or corrected)
  byte unsigned init[];  // area preloaded into the slot (rx for decode, data for encode)
  buf_word_t tail[$];  // slot words after the area's last word, as preloaded
  string what;  // description for messages
  // measurements
  longint t_accept;
  longint t_res;
  longint t_last_rd;  // last lane read response of the slot
  int lane;  // lane port that read the slot (-1 none)

  function new();
    lane = -1;
    t_last_rd = -1;
  endfunction

  function string str();
    return $sformatf(
        "%s %s slot %0d tag %0d sect %0d t %0d nerr %0d",
        enc ? "enc" : "dec",
        what,
        slot,
        tag,
        sect,
        t,
        nerr
    );
  endfunction
endclass
