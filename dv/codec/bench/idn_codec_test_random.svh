// idn_codec_test_random: random traffic on a fixed seed. Decode jobs at random t with 0,
// 1, t/2, t, t+1 or random errors (some in the first block's leading bits), wrong expected
// address tags, stored CRC fields that do not match (a miscorrection as the CRC sees it),
// erased jobs (zero count at or below the threshold, and exactly at it), raw jobs, and
// encode jobs, mixed on every port, with random back-pressure on the buffer
// grants and both result outputs and random gaps between jobs. Plusarg +njobs=<n>.
class idn_codec_test_random extends idn_codec_test;
  function new(idn_codec_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int unsigned njobs;
    if (!$value$plusargs("njobs=%d", njobs)) njobs = 80;
    env.erased_thresh = $urandom_range(200, 8);
    env.set_ctl();
    env.pressure(60, 50, 30);
    for (int unsigned n = 0; n < njobs; n++) begin
      int unsigned t;
      int unsigned tag;
      int unsigned sect;
      t = rand_t();
      tag = $urandom_range(CFG.NUM_TAGS - 1);
      sect = $urandom_range(idn_pkg::IDN_SMASK_W - 1);
      case ($urandom_range(
          19
      ))
        0, 1, 2, 3: env.enc_random(t, tag, sect);
        4: env.dec_special(1'b0, t, tag, sect);
        5: env.dec_special(1'b1, t, tag, sect);
        6: env.dec_random(t, $urandom_range(t), 1'b1, tag, sect);
        7: env.dec_random(t, 1 + $urandom_range(t - 1), 1'b0, tag, sect, 1'b1);
        8: env.dec_badcrc(t, $urandom_range(t), tag, sect);
        default: env.dec_random(t, rand_nerr(t), 1'b0, tag, sect);
      endcase
    end
    env.drain(400000, "random traffic");
  endtask
endclass
