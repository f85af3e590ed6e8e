// idn_test_small: the small commands: read ID at addresses 00h and 20h (result: the four
// ID bytes of the die), read status of an idle die (E0h), set features then get features
// of the same address (P1..P4 round trip, also checked on the die), and reset, on the
// first and the last die.
class idn_test_small extends idn_test_base;
  function new(idn_env env);
    super.new(env);
  endfunction

  task body();
    idn_cmd c;
    int unsigned dies[2] = '{0, NUM_DIES - 1};
    foreach (dies[i]) begin
      int unsigned d = dies[i];
      c = mk(IDN_OPC_READ_ID, d, 2'b00, 0, 0);
      c.feat_addr = 8'h00;
      do_cmd(c, i);
      c = mk(IDN_OPC_READ_ID, d, 2'b00, 0, 0);
      c.feat_addr = 8'h20;
      do_cmd(c, i);
      c = mk(IDN_OPC_READ_STATUS, d, 2'b00, 0, 0);
      do_cmd(c, i);
      c = mk(IDN_OPC_SET_FEAT, d, 2'b00, 0, 0, 32'h0403_0201 + d);
      c.feat_addr = 8'h10;
      do_cmd(c, i);
      if (env.phy[d/DPC].die[d%DPC].feature(8'h10) != 32'h0403_0201 + d)
        idn_env_log::err("test", $sformatf(
                         "die %0d feature 10h = %08h after set features",
                         d,
                         env.phy[d/DPC].die[d%DPC].feature(
                             8'h10
                         )
                         ));
      c = mk(IDN_OPC_GET_FEAT, d, 2'b00, 0, 0);
      c.feat_addr = 8'h10;
      do_cmd(c, i);
      c = mk(IDN_OPC_RESET, d, 2'b00, 0, 0);
      do_cmd(c, i);
    end
  endtask
endclass
