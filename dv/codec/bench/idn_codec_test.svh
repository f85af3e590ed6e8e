// idn_codec_test: base of the codec bench tests. Owns the environment; run() starts the
// models, waits for the end of reset, runs body() and leaves the verdict to the bench top.
// Helpers: the t values that have galois vector files for the configuration's field, and
// the vector cases of one t.
class idn_codec_test;
  idn_codec_env env;
  string name;
  string dir;
  bit target_fail;  // a measured figure missed its target
  string fail_msg;  // the figures that missed

  function new(idn_codec_env env, string name);
    this.env  = env;
    this.name = name;
    if (!$value$plusargs("cases=%s", dir)) dir = "dv/tests/cases";
    target_fail = 1'b0;
    fail_msg = "";
  endfunction

  function void t_list(output int unsigned tv[$]);
    if (CFG.GF_M == 14 || CFG.GF_M == 15) tv = '{4, 17, 40, 72};
    else if (CFG.GF_M == 13) tv = '{4, 8};
    else $fatal(1, "no vectors for GF(2^%0d)", CFG.GF_M);
  endfunction

  function void cases(int unsigned t, output idn_ref_pkg::idn_ref_case c[$]);
    idn_ref_pkg::idn_ref_vec_file::read(idn_ref_pkg::idn_ref_vec_file::path(
                                        dir, CFG.GF_M, CFG.SECTOR_BYTES, t), c);
  endfunction

  function int unsigned rand_t();
    return $urandom_range(CFG.T_MAX, CFG.T_MIN);
  endfunction

  // Error count drawn from 0, 1, t/2, t, t+1 and random up to t
  function int unsigned rand_nerr(int unsigned t);
    case ($urandom_range(
        5
    ))
      0: return 0;
      1: return 1;
      2: return t / 2;
      3: return t;
      4: return t + 1;
      default: return $urandom_range(t);
    endcase
  endfunction

  // Records a missed target (the test fails with the figures)
  function void miss(string what);
    target_fail = 1'b1;
    fail_msg = (fail_msg == "") ? what : {fail_msg, "; ", what};
  endfunction

  virtual task body();
  endtask

  task run();
    env.start();
    wait (env.vif.rst_n === 1'b1);
    repeat (5) @(negedge env.vif.clk);
    body();
  endtask
endclass
