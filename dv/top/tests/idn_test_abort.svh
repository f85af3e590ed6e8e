// idn_test_abort: abort by tag of queued commands. A long erase occupies a die; reads of
// the same block queue behind it (same-block order). Aborting one queued read completes it
// ABORTED with nothing written to its host buffer; the other reads and the erase complete
// normally (the page reads as erased).
class idn_test_abort extends idn_test_base;
  function new(idn_env env);
    super.new(env);
  endfunction

  task body();
    idn_cmd e, r[3];
    int unsigned t = CFG.T_MIN;
    env.set_die_times(4000, 12000, 80000);
    e = mk(IDN_OPC_ERASE, 0, 2'b01, 6, 0);
    env.fw.submit(e, 0);
    foreach (r[i]) begin
      r[i] = mk(IDN_OPC_READ, 0, 2'b01, 6, i, '0, t);
      env.fw.submit(r[i], 0);
    end
    env.wait_core(3000);
    // The aborted read: expected ABORTED, its buffer untouched.
    r[1].exp_status  = IDN_ST_ABORTED;
    r[1].chk_result  = 0;
    r[1].chk_cbits   = 0;
    r[1].chk_retries = 0;
    foreach (r[1].exp_buf[j]) r[1].exp_buf[j] = r[1].fill;
    env.cov.sample_abort(0);
    env.fw.abort(r[1].tag);
    foreach (r[i]) wait_done(r[i]);
    wait_done(e);
  endtask
endclass
