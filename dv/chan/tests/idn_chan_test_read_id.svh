// chan_read_id: read ID at addresses 00h and 20h on every die; the event result carries the
// first four ID bytes, the first byte in bits [7:0].
class idn_chan_test_read_id extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    for (int d = 0; d < ND; d++) begin
      for (int a = 0; a < 2; a++) begin
        idn_chan_op_rec r = mk(IDN_NOP_READ_ID, d);
        r.op.feat_addr = a ? 8'h20 : 8'h00;
        r.chk_result   = 1;
        r.exp_result   = env.phy.die[d].id_word(r.op.feat_addr);
        env.issue(r);
      end
    end
    env.wait_idle();
  endtask
endclass
