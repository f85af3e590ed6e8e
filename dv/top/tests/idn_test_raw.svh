// idn_test_raw: raw program and raw read of a two-plane page at t = T_MAX (area A(t) per
// sector, host stride A(t) rounded up to 64 bytes): the die holds the host bytes as they are
// at column i*A(t) (no scrambler, CRC or parity), and a raw read returns them, with injected
// bit errors left uncorrected.
// A scatter list holds at most eight segments of 4 KiB (512 units of 64 bytes), so a raw
// command can name at most 512 / ceil(A(t)/64) sectors: in the datacenter configuration
// (A(72) = 1,158 bytes, 19 units per sector) 26 of the 32 sectors of a two-plane page. The
// test takes the lowest sectors of each plane, the same number per plane, as many as fit:
// all four per plane in boot, 13 per plane in the datacenter configuration.
class idn_test_raw extends idn_test_base;
  function new(idn_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned t = CFG.T_MAX;
    int unsigned n_unit = (idn_area_bytes(CFG, t) + 63) / 64;  // host units per raw sector
    int unsigned per_plane = 512 / n_unit / 2;
    logic [31:0] m;
    idn_cmd c;
    if (per_plane > SPP) per_plane = SPP;
    m = ((32'(1) << per_plane) - 1) | (((32'(1) << per_plane) - 1) << IDN_SPP_MAX);
    idn_env_log::info("test", $sformatf(
                      "raw two-plane page at t = %0d: %0d sectors per plane of %0d, %0d units each",
                      t,
                      per_plane,
                      SPP,
                      n_unit
                      ));
    c = mk(IDN_OPC_RAW_PROGRAM, 0, 2'b11, 12, 0, m, t);
    do_cmd(c, 3);
    env.refm.inject_errors(0, 1, 12, 0, 1, 5, t);
    c = mk(IDN_OPC_RAW_READ, 0, 2'b11, 12, 0, m, t);
    do_cmd(c, 3);
  endtask
endclass
