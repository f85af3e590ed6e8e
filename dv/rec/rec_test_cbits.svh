// rec_test_cbits: the corrected-bit fields of a read's completion (interfaces chapter,
//   completion entry: tot_cbits, the bits corrected in the command, and max_cbits, the most
//   bits corrected in one sector; recovery engine chapter, command record).
// Function: test rec_cbits. Two reads of different tags whose sector results interleave:
//   tag 7 (four sectors: CORRECTED 3, CORRECTED 9, CLEAN, CORRECTED 5) and tag 8 (two
//   sectors: CORRECTED 250, CORRECTED 1), each followed by a read of the same tag with no
//   corrected sector. Expected values are the sums and maxima of the bits given in the
//   results, written out per case; every other field is checked as in rec_test.
// Latency, handshakes: those of rec_test.
class rec_test_cbits extends rec_test;
  function new(virtual idn_rec_if vif, string name, string test);
    super.new(vif, name, test);
  endfunction

  task check_bits(rec_xfer#(idn_cpl_req_t) x, int tot, int max);
    if (x == null) return;
    check((int'(x.d.tot_cbits) == tot) && (int'(x.d.max_cbits) == max), $sformatf(
          "tag %0d: corrected bits total %0d, most %0d, expected %0d, %0d",
          x.d.tag,
          x.d.tot_cbits,
          x.d.max_cbits,
          tot,
          max
          ));
  endtask

  task t_cbits();
    rec_xfer #(idn_cpl_req_t) x;
    env.cmd(mk_cmd(IDN_NOP_READ, 7, 0, 'hf, 1'b0, 0, 0));
    env.cmd(mk_cmd(IDN_NOP_READ, 8, 1, 'h3, 1'b0, 0, 0));
    sec(7, 0, 10, IDN_SR_CORRECTED, 3);
    sec(8, 0, 20, IDN_SR_CORRECTED, 250);
    sec(7, 1, 11, IDN_SR_CORRECTED, 9);
    sec(7, 2, 12, IDN_SR_CLEAN, 0);
    sec(8, 1, 21, IDN_SR_CORRECTED, 1);
    sec(7, 3, 13, IDN_SR_CORRECTED, 5);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, 8, 1'b0, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, 7, 1'b0, 0);
    settle();
    check(n_dlv(7, 1'b0) == 4, "tag 7: not four deliveries");
    check(n_dlv(8, 1'b0) == 2, "tag 8: not two deliveries");
    for (int s = 0; s < 4; s++) dev(IDN_DEV_DELIVERED, 7, s);
    for (int s = 0; s < 2; s++) dev(IDN_DEV_DELIVERED, 8, s);
    wait_cpl(7, x);
    check_cpl(x, IDN_ST_OK, '0, 0);
    check_bits(x, 17, 9);
    wait_cpl(8, x);
    check_cpl(x, IDN_ST_OK, '0, 0);
    check_bits(x, 251, 250);
    // The next command of each tag starts from zero.
    env.cmd(mk_cmd(IDN_NOP_READ, 7, 0, 'h1, 1'b0, 0, 0));
    env.cmd(mk_cmd(IDN_NOP_READ, 8, 1, 'h1, 1'b0, 0, 0));
    sec(7, 0, 14, IDN_SR_CLEAN, 0);
    sec(8, 0, 22, IDN_SR_CORRECTED, 2);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, 7, 1'b0, 0);
    ev(IDN_EV_DATA_DONE, IDN_NOP_READ, 8, 1'b0, 0);
    settle();
    dev(IDN_DEV_DELIVERED, 7, 0);
    dev(IDN_DEV_DELIVERED, 8, 0);
    settle();
    check((n_cpl(7) == 2) && (n_cpl(8) == 2), "the second commands did not complete");
    foreach (env.cpl_log[i]) x = (env.cpl_log[i].d.tag == 7) ? env.cpl_log[i] : x;
    check_bits(x, 0, 0);
    foreach (env.cpl_log[i]) x = (env.cpl_log[i].d.tag == 8) ? env.cpl_log[i] : x;
    check_bits(x, 2, 2);
  endtask

  // The reset and verdict of rec_test::run, with this class's test.
  task run();
    idn_ctl_t c;
    env.idle_inputs();
    c = '0;
    c.opt[IDN_OPT_RETRY_FADDR].en = 1'b1;
    c.opt[IDN_OPT_RETRY_FADDR].code = 8'h89;
    vif.ctl = c;
    vif.rst_n = 1'b0;
    env.start();
    idle(5);
    vif.rst_n = 1'b1;
    idle(5);
    case (test)
      "rec_cbits": t_cbits();
      default: fail($sformatf("unknown test %s", test));
    endcase
    idle(50);
    vif.test_done = 1'b1;
    if (errors != 0) begin
      $display("IDN-TEST FAIL %s: %0d errors, first at %s", name, errors, first_err);
      $fatal(1, "test failed");
    end
    $display("IDN-TEST PASS %s", name);
    $finish;
  endtask
endclass
