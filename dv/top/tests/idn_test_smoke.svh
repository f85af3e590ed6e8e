// idn_test_smoke: one program and one read end to end. A full one-plane page is programmed
// on die 0 through ring 0 and read back through ring 1; then a full two-plane page on the
// last die through rings 2 and 3. t = 40 (datacenter) or T_MAX (boot, 8); after each
// program t/2 random bit errors are injected into every stored sector area (20 at t = 40),
// so the read corrects every sector. Checks the completions (status, masks, corrected-bit
// counts), every host byte, and the flash contents (data, address tag, CRC and BCH parity).
class idn_test_smoke extends idn_test_base;
  function new(idn_env env);
    super.new(env);
  endfunction

  task prog_read(int unsigned die, logic [1:0] planes, int unsigned blk, int unsigned pg,
                 int unsigned t, int unsigned rp, int unsigned rr);
    idn_cmd c;
    c = mk(IDN_OPC_PROGRAM, die, planes, blk, pg, '0, t);
    do_cmd(c, rp);
    for (int b = 0; b < 32; b++)
      if (c.sect_mask[b])
        env.refm.inject_errors(die, b / IDN_SPP_MAX, blk, pg, b % IDN_SPP_MAX, t / 2, t);
    c = mk(IDN_OPC_READ, die, planes, blk, pg, '0, t);
    do_cmd(c, rr);
    if (c.exp_tot == 0) idn_env_log::err("test", "smoke read expected no corrections");
  endtask

  task body();
    int unsigned t = (CFG.T_MAX >= 40) ? 40 : CFG.T_MAX;
    prog_read(0, 2'b01, 1, 0, t, 0, 1);
    prog_read(NUM_DIES - 1, CFG.PLANES > 1 ? 2'b11 : 2'b01, 2, 3, t, 2, 3);
  endtask
endclass
