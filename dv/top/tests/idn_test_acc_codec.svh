// idn_test_acc_codec: acceptance measurement 3 of the test plan. Datacenter, t = 72: a page
// is programmed, one sector gets 72 bit errors and another none, and each is read alone
// on an idle block. The probe gives the cycles from the decode job's acceptance to the
// sector result; the lane's streaming of the codeword (ceil(8 A(t) / p) cycles at one
// block per cycle) is subtracted to give the cycles from the last codeword beat into the
// lane to the sector result. Targets: at most 400 with 72 errors, at most 24 clean. The
// subtraction assumes the lane starts streaming when it accepts the job (no queueing: the
// codec is idle), so the figure is an estimate from the codec's boundary.
class idn_test_acc_codec extends idn_test_base;
  localparam int unsigned TARGET_ERR = 400;
  localparam int unsigned TARGET_CLEAN = 24;

  function new(idn_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned t = CFG.T_MAX;
    int unsigned stream = (idn_stored_bits(CFG, t) + CFG.LANE_W - 1) / CFG.LANE_W;
    longint l_err, l_clean;
    idn_cmd c;
    fast_nand();
    c = mk(IDN_OPC_PROGRAM, 0, 2'b01, 70, 0, '0, t);
    do_cmd(c, 0);
    env.refm.inject_errors(0, 0, 70, 0, 0, t, t);
    idn_codec_probe::lat.delete();
    c = mk(IDN_OPC_READ, 0, 2'b01, 70, 0, 32'h1, t);
    do_cmd(c, 0);
    l_err = idn_codec_probe::lat.size() != 0 ? idn_codec_probe::lat[$] : -1;
    idn_codec_probe::lat.delete();
    c = mk(IDN_OPC_READ, 0, 2'b01, 70, 0, 32'h2, t);
    do_cmd(c, 0);
    l_clean = idn_codec_probe::lat.size() != 0 ? idn_codec_probe::lat[$] : -1;
    $display("%s", $sformatf("IDN-MEASURE acc_codec_lat: t=%0d, %0d errors: %s", t, t,
                             $sformatf("job to result %0d cycles, minus %0d streaming = %0d %s",
                                       l_err, stream, l_err - stream, $sformatf("(target <= %0d)",
                                                                                TARGET_ERR))));
    $display("%s", $sformatf("IDN-MEASURE acc_codec_lat: clean: %s",
                             $sformatf("job to result %0d cycles, minus %0d streaming = %0d %s",
                                       l_clean, stream, l_clean - stream,
                                       $sformatf("(target <= %0d)", TARGET_CLEAN))));
    if (l_err < 0 || l_clean < 0) idn_env_log::err("acc", "no decode job or result observed");
    if (l_err - stream > TARGET_ERR)
      idn_env_log::err("acc", $sformatf(
                       "%0d cycles with %0d errors, above %0d", l_err - stream, t, TARGET_ERR));
    if (l_clean - stream > TARGET_CLEAN)
      idn_env_log::err("acc", $sformatf(
                       "%0d cycles for a clean sector, above %0d", l_clean - stream, TARGET_CLEAN));
  endtask
endclass
