// idn_test_host: the host side of data commands.
// * Scatter lists of one to eight segments with odd lengths (in 64-byte units) placed so that
//   segments cross 4 KiB boundaries, for programs and reads (the AXI protocol checker
//   asserts that no burst crosses 4 KiB, so the DMA must split there); every byte checked.
// * Sector-mask subsets: single sectors, alternate sectors, the last sector of each plane and
//   random subsets, read from fully programmed pages, and programs of subsets.
// * Scrambler seed per page: the same data programmed on two pages (and on both planes) is
//   stored differently on the die and reads back right from both.
// * Outstanding transactions: with a long fixed AXI latency, many one-sector programs and
//   reads at once whose host buffers are eight equal segments, each placed across a 4 KiB
//   boundary at its middle, keep AXI_MAX_RD reads and AXI_MAX_WR writes outstanding (the
//   protocol checker bounds them and checks distinct IDs); the memory model's maxima must
//   reach both limits (the DMA chapter: reads stay outstanding up to the master's limit).
//   A 1 KiB sector (datacenter) is eight pieces of two 64-byte units, each split by the AXI
//   master at its 4 KiB boundary: 16 bursts; a 512-byte sector (boot) is eight one-unit
//   pieces: 8 bursts.
// * Whole-page buffers: with a longer fixed AXI latency (800 core cycles), two-plane
//   programs and then reads of every die with the firmware's own scatter lists (at most
//   eight segments of up to 4 KiB at random 64-byte offsets, so one or two bursts per
//   sector). The DMA holds one program sector per read ID and one delivery per write ID, up
//   to half the buffer's slots (DMA chapter, Throughput), so in the datacenter configuration
//   the memory model's maxima must reach AXI_MAX_RD reads and AXI_MAX_WR writes with these
//   buffers too. The boot DMA holds eight of each (its buffer has 16 slots), fewer than its
//   ID pools: its maxima are printed, not checked.
// Random AXI latency, out-of-order and interleaved read responses and back-pressure on the
// five channels throughout the first phases.
class idn_test_host extends idn_test_base;
  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.backpressure(60);
    env.cfg.lat_max = 50;
    env.cfg.interleave = 1;
  endfunction

  // Segments with odd lengths covering n bytes; each placed to cross a 4 KiB boundary when
  // it is longer than one unit.
  function void odd_sgl(idn_cmd c, int unsigned n, int unsigned nseg);
    int unsigned nunit = n / 64;
    int unsigned len[$];
    int unsigned left;
    c.seg.delete();
    if (nseg > nunit) nseg = nunit;
    if (nseg > 8) nseg = 8;
    while (nunit > 64 * nseg) nseg++;
    for (int i = 0; i < nseg; i++) len.push_back(1);
    left = nunit - nseg;
    // Grow in steps of two (lengths stay odd), the last segment takes the rest.
    for (int i = 0; i < nseg - 1 && left >= 2; i++) begin
      int unsigned add = 2 * $urandom_range(((left / 2) < 31 ? left / 2 : 31), 0);
      len[i] += add;
      left -= add;
    end
    len[nseg-1] += left;
    while (len[nseg-1] > 64) begin  // spread an overflow back
      for (int i = 0; i < nseg - 1 && len[nseg-1] > 64; i++)
      if (len[i] < 64) begin
        len[i]++;
        len[nseg-1]--;
      end
    end
    foreach (len[i]) begin
      idn_cmd::seg_t s;
      longint base = (env.fw.buf_ptr + 64'hFFF) & ~64'hFFF;  // next 4 KiB boundary
      int unsigned nbefore = (len[i] > 1) ? $urandom_range(len[i] - 1, 1) : 0;
      s.addr = base + 64'h1000 - 64 * nbefore;
      s.len = len[i];
      env.fw.buf_ptr = s.addr + 64 * len[i] + 64;
      c.seg.push_back(s);
    end
  endfunction

  // Eight equal segments, each straddling a 4 KiB boundary at its middle: every sector is
  // cut into several bursts (segment ends and 4 KiB), so many reads or writes are in flight.
  // For one 1 KiB sector (16 units) the segments are two units long: 16 one-unit bursts.
  function void split_sgl(idn_cmd c, int unsigned n);
    int unsigned len = n / 64 / 8;
    c.seg.delete();
    for (int i = 0; i < 8; i++) begin
      idn_cmd::seg_t s;
      longint base = (env.fw.buf_ptr + 64'hFFF) & ~64'hFFF;
      s.addr = base + 64'h1000 - 64 * (len / 2);
      s.len = len;
      env.fw.buf_ptr = s.addr + 64 * len + 64;
      c.seg.push_back(s);
    end
  endfunction

  task sgl_phase();
    int unsigned t = CFG.T_MIN;
    logic [1:0] planes = CFG.PLANES > 1 ? 2'b11 : 2'b01;
    for (int ns = 1; ns <= 8; ns++) begin
      idn_cmd p, r;
      p = mk(IDN_OPC_PROGRAM, ns % NUM_DIES, planes, 140, ns, '0, t);
      odd_sgl(p, p.need_bytes(), ns);
      env.fw.submit(p, ns % 4);
      r = mk(IDN_OPC_READ, ns % NUM_DIES, planes, 140, ns, '0, t);
      odd_sgl(r, r.need_bytes(), 9 - ns);
      env.fw.submit(r, ns % 4);
    end
    env.fw.wait_idle();
  endtask

  task mask_phase();
    int unsigned t = CFG.T_MAX;
    logic [1:0] planes = CFG.PLANES > 1 ? 2'b11 : 2'b01;
    logic [31:0] full = full_mask(planes);
    logic [31:0] masks[$];
    idn_cmd p, r;
    int unsigned d = 0;
    p = mk(IDN_OPC_PROGRAM, d, planes, 141, 0, '0, t);
    do_cmd(p, 0);
    for (int b = 0; b < 32; b++)
      if (full[b]) env.refm.inject_errors(d, b / IDN_SPP_MAX, 141, 0, b % IDN_SPP_MAX, t / 2, t);
    for (int b = 0; b < 32; b++) if (full[b]) masks.push_back(32'(1) << b);
    masks.push_back(full & 32'h5555_5555);
    masks.push_back(full & 32'hAAAA_AAAA);
    masks.push_back((32'(1) << (SPP - 1)) | (32'(1) << (IDN_SPP_MAX + SPP - 1)));
    for (int k = 0; k < 6; k++) begin
      logic [31:0] m;
      do m = $urandom() & full; while (m == 0);
      masks.push_back(m);
    end
    foreach (masks[j]) begin
      if ((masks[j] & full) == 0) continue;
      r = mk(IDN_OPC_READ, d, planes, 141, 0, masks[j] & full, t);
      env.fw.submit(r, j % 4);
    end
    env.fw.wait_idle();
    // Programs of subsets, read back whole (unwritten sectors read as erased).
    for (int k = 0; k < 3; k++) begin
      logic [31:0] m;
      do m = $urandom() & full; while (m == 0 || m == full);
      p = mk(IDN_OPC_PROGRAM, d, planes, 142, k, m, t);
      do_cmd(p, 1);
      r = mk(IDN_OPC_READ, d, planes, 142, k, '0, t);
      do_cmd(r, 1);
    end
  endtask

  task scr_phase();
    int unsigned t = CFG.T_MIN;
    int unsigned d = NUM_DIES - 1;
    logic [1:0] planes = CFG.PLANES > 1 ? 2'b11 : 2'b01;
    idn_cmd p[2], r;
    int unsigned same = 0, tot = 0;
    byte unsigned data[];
    p[0] = mk(IDN_OPC_PROGRAM, d, planes, 143, 0, '0, t);
    data = new[p[0].need_bytes()];
    foreach (data[j]) data[j] = 8'($urandom);
    // The same sector data in every sector of both pages.
    for (int j = 0; j < data.size(); j++) data[j] = data[j%S];
    p[0].wdata = data;
    p[1] = mk(IDN_OPC_PROGRAM, d, planes, 143, 1, '0, t);
    p[1].wdata = data;
    foreach (p[j]) do_cmd(p[j], 2);
    // Stored bytes of sector 0 of the two pages, and of plane 0 and plane 1.
    for (int c = 0; c < S; c++) begin
      tot++;
      if (env.refm.die[d].peek(143, 0, 0, c) == env.refm.die[d].peek(143, 0, 1, c)) same++;
    end
    if (same * 4 > tot)
      idn_env_log::err("test", $sformatf(
                       "same data on two pages: %0d of %0d stored bytes equal", same, tot));
    same = 0;
    for (int c = 0; c < S; c++)
      if (env.refm.die[d].peek(
              143, 0, 0, c
          ) == env.refm.die[d].peek(
              143, 0, 0, c + idn_area_bytes(CFG, t)
          ))
        same++;
    if (same * 4 > tot)
      idn_env_log::err(
          "test", $sformatf(
          "same data in two sectors of a page: %0d of %0d stored bytes equal", same, tot));
    foreach (p[j]) begin
      r = mk(IDN_OPC_READ, d, planes, 143, j, '0, t);
      do_cmd(r, 2);
    end
  endtask

  task outstanding_phase();
    int unsigned t = CFG.T_MIN;
    idn_cmd c;
    int unsigned npg = (NUM_DIES >= 8) ? 2 : 4;
    env.cfg.backpressure(100);
    env.cfg.interleave = 0;
    env.cfg.fixed_lat = 1;
    env.cfg.fixed_lat_cyc = 400;
    env.mem.max_rd_out = 0;
    env.mem.max_wr_out = 0;
    // Programs: many data reads at once (small segments, so many bursts per command).
    for (int g = 0; g < npg; g++) begin
      for (int d = 0; d < NUM_DIES; d++) begin
        c = mk(IDN_OPC_PROGRAM, d, 2'b01, 144, g, 32'(1) << (d % SPP), t);
        split_sgl(c, c.need_bytes());
        env.fw.submit(c, d % 4, -1, 0);
      end
      for (int q = 0; q < 4; q++) env.fw.doorbell(q);
    end
    env.fw.wait_idle(4_000_000);
    // Reads: many data writes at once.
    for (int g = 0; g < npg; g++) begin
      for (int d = 0; d < NUM_DIES; d++) begin
        c = mk(IDN_OPC_READ, d, 2'b01, 144, g, 32'(1) << (d % SPP), t);
        split_sgl(c, c.need_bytes());
        env.fw.submit(c, d % 4, -1, 0);
      end
      for (int q = 0; q < 4; q++) env.fw.doorbell(q);
    end
    env.fw.wait_idle(4_000_000);
    idn_env_log::info("test", $sformatf(
                      "at most %0d reads and %0d writes outstanding (limits %0d, %0d)",
                      env.mem.max_rd_out,
                      env.mem.max_wr_out,
                      CFG.AXI_MAX_RD,
                      CFG.AXI_MAX_WR
                      ));
    if (env.mem.max_rd_out != CFG.AXI_MAX_RD)
      idn_env_log::err(
          "test", $sformatf(
          "%0d reads outstanding at most, %0d expected", env.mem.max_rd_out, CFG.AXI_MAX_RD));
    if (env.mem.max_wr_out != CFG.AXI_MAX_WR)
      idn_env_log::err(
          "test", $sformatf(
          "%0d writes outstanding at most, %0d expected", env.mem.max_wr_out, CFG.AXI_MAX_WR));
    // The firmware reads every ring on a completion interrupt, so it may reap a completion
    // whose write response is still 400 cycles away: let the memory model close every
    // transaction (bounded; the final check reports any still open), then random latency.
    begin
      longint t0 = env.evif.ccyc;
      while (env.mem.outstanding() != 0 && env.evif.ccyc - t0 < 5000) @(negedge env.evif.clk_core);
    end
    env.cfg.fixed_lat = 0;
  endtask

  task page_phase();
    int unsigned t = CFG.T_MIN;
    logic [1:0] planes = CFG.PLANES > 1 ? 2'b11 : 2'b01;
    int unsigned npg = (NUM_DIES >= 8) ? 1 : 4;
    bit dc = (CFG.BUF_SECTORS / 2 >= CFG.AXI_MAX_RD);
    idn_cmd c;
    env.cfg.backpressure(100);
    env.cfg.interleave = 0;
    env.cfg.fixed_lat = 1;
    env.cfg.fixed_lat_cyc = 1000;  // 800 core cycles
    env.mem.max_rd_out = 0;
    env.mem.max_wr_out = 0;
    for (int g = 0; g < npg; g++) begin
      for (int d = 0; d < NUM_DIES; d++) begin
        c = mk(IDN_OPC_PROGRAM, d, planes, 145, g, '0, t);
        env.fw.submit(c, d % 4, -1, 0);
      end
    end
    for (int q = 0; q < 4; q++) env.fw.doorbell(q);
    env.fw.wait_idle(4_000_000);
    for (int g = 0; g < npg; g++) begin
      for (int d = 0; d < NUM_DIES; d++) begin
        c = mk(IDN_OPC_READ, d, planes, 145, g, '0, t);
        env.fw.submit(c, d % 4, -1, 0);
      end
    end
    for (int q = 0; q < 4; q++) env.fw.doorbell(q);
    env.fw.wait_idle(4_000_000);
    idn_env_log::info("test", $sformatf(
                      "whole pages: at most %0d reads and %0d writes outstanding (limits %0d, %0d)",
                      env.mem.max_rd_out,
                      env.mem.max_wr_out,
                      CFG.AXI_MAX_RD,
                      CFG.AXI_MAX_WR
                      ));
    if (dc && env.mem.max_rd_out != CFG.AXI_MAX_RD)
      idn_env_log::err("test", $sformatf(
                       "whole pages: %0d reads outstanding at most, %0d expected",
                       env.mem.max_rd_out,
                       CFG.AXI_MAX_RD
                       ));
    if (dc && env.mem.max_wr_out != CFG.AXI_MAX_WR)
      idn_env_log::err("test", $sformatf(
                       "whole pages: %0d writes outstanding at most, %0d expected",
                       env.mem.max_wr_out,
                       CFG.AXI_MAX_WR
                       ));
    begin
      longint t0 = env.evif.ccyc;
      while (env.mem.outstanding() != 0 && env.evif.ccyc - t0 < 5000) @(negedge env.evif.clk_core);
    end
    env.cfg.fixed_lat = 0;
  endtask

  task body();
    fast_nand();
    sgl_phase();
    mask_phase();
    scr_phase();
    outstanding_phase();
    page_phase();
  endtask
endclass
