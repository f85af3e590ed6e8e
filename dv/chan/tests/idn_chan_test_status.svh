// chan_status: the read status operation on idle dies returns the status byte (WP#, RDY and
// ARDY set: E0h) in the event result bits [7:0].
class idn_chan_test_status extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    for (int d = 0; d < ND; d++) begin
      idn_chan_op_rec r = mk(IDN_NOP_READ_STATUS, d);
      r.chk_result = 1;
      r.exp_result = 32'h0000_00E0;
      env.issue(r);
    end
    env.wait_idle();
  endtask
endclass
