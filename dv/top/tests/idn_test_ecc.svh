// idn_test_ecc: reads at strength t (+t=<n>) with 0, 1, t/2, t and t+1 errors per sector,
// errors in the parity bytes and in the last lane block. A whole page (datacenter: plane 0;
// boot: both planes) is programmed at t, bit errors are injected into the stored sector
// areas, and the page is read with read retry off: the t+1 sectors complete as
// uncorrectable in the result mask and are not written to host memory (never delivered as
// clean), the others are delivered corrected with the right corrected-bit counts. A second
// read of only the correctable sectors completes OK.
class idn_test_ecc extends idn_test_base;
  function new(idn_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned t;
    logic [1:0] planes = (SPP >= 16) ? 2'b01 : 2'b11;
    logic [31:0] ok_mask = '0;
    idn_cmd p, r;
    int unsigned k = 0;
    if (!$value$plusargs("t=%d", t)) t = CFG.T_MAX;
    p = mk(IDN_OPC_PROGRAM, 1 % NUM_DIES, planes, 5, 7, '0, t);
    do_cmd(p, 0);
    for (int b = 0; b < 32; b++) begin
      int unsigned n, where;
      if (!p.sect_mask[b]) continue;
      where = 0;
      case (k)
        0: n = 0;
        1: n = 1;
        2: n = t / 2;
        3: n = t;
        4: n = t + 1;
        5: begin
          n = t;
          where = 1;
        end
        6: begin
          n = (t < CFG.LANE_W) ? t : CFG.LANE_W;  // the last block holds LANE_W bits
          where = 2;
        end
        7: begin
          n = t + 1;
          where = 3;
        end
        8: begin
          n = t;
          where = 3;
        end
        default: n = $urandom_range(t, 0);
      endcase
      env.refm.inject_errors(p.die, b / IDN_SPP_MAX, p.block, p.page, b % IDN_SPP_MAX, n, t, where);
      if (n <= t) ok_mask[b] = 1;
      k++;
    end
    r = mk(IDN_OPC_READ, p.die, planes, p.block, p.page, '0, t);
    do_cmd(r, 1);
    r = mk(IDN_OPC_READ, p.die, planes, p.block, p.page, ok_mask, t);
    do_cmd(r, 2);
  endtask
endclass
