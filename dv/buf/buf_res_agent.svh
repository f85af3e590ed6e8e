// buf_res_agent: drives the reservation, next-slot lookup and free ports.
// Function: reservations are served in the order callers queue them (one driver thread
//   presents them on the port, the port being the head of the queue); each grant is checked
//   against the scoreboard, and a request that fits the model for LIVE_CYCLES cycles without
//   a grant fails the test (starvation). walk() follows a chain through a lookup port and
//   checks the lookup latency; free() returns a slot through a free port. Ready of the
//   reservation response is randomly delayed.
class buf_res_req;
  int count;
  bit prog;
  int head;
  bit done;
  longint unsigned t_grant;
endclass

class buf_res_agent;
  virtual idn_buf_if     vif;
  buf_sb                 sb;
  mailbox #(buf_res_req) q;
  semaphore              nxt_lock      [ N_NXT];
  semaphore              free_lock     [N_FREE];
  int unsigned           rsp_stall_pct;
  buf_res_req            order         [     $];  // grant order, checked against queue order

  function new(virtual idn_buf_if vif, buf_sb sb);
    this.vif = vif;
    this.sb  = sb;
    q        = new();
    foreach (nxt_lock[i]) nxt_lock[i] = new(1);
    foreach (free_lock[i]) free_lock[i] = new(1);
    rsp_stall_pct = 30;
  endfunction

  function void idle();
    vif.res_req_valid = 1'b0;
    vif.res_req       = '0;
    vif.res_rsp_ready = 1'b0;
    vif.nxt_valid     = '0;
    vif.nxt_slot      = '0;
    vif.free_valid    = '0;
    vif.free          = '0;
    vif.rel_valid     = 1'b0;
    vif.rel           = '0;
  endfunction

  // Queue a reservation and wait for its response.
  task reserve(int count, bit prog, output int head);
    buf_res_req r = new();
    r.count = count;
    r.prog  = prog;
    q.put(r);
    wait (r.done);
    head = r.head;
  endtask

  task run();
    buf_res_req r;
    int fit_cycles;
    forever begin
      q.get(r);
      @(negedge vif.clk);
      vif.res_req.count = (idn_pkg::IDN_SECT_W + 1)'(r.count);
      vif.res_req.prog = r.prog;
      vif.res_req_valid = 1'b1;
      fit_cycles = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.res_req_ready) break;
        if (sb.fits(r.count, r.prog)) fit_cycles++;
        else fit_cycles = 0;
        if (fit_cycles > LIVE_CYCLES) begin
          sb.fail($sformatf(
                  "reservation of %0d (prog %0d) not granted with %0d free",
                  r.count,
                  r.prog,
                  sb.free_slots()
                  ));
        end
      end
      sb.grant(r.count, r.prog);
      r.t_grant = vif.cycle;
      @(negedge vif.clk);
      vif.res_req_valid = 1'b0;
      forever begin
        vif.res_rsp_ready = ($urandom_range(99) >= rsp_stall_pct);
        @(posedge vif.clk);
        if (vif.res_rsp_valid && vif.res_rsp_ready) break;
        @(negedge vif.clk);
      end
      r.head = int'(vif.res_rsp.head_slot);
      if (vif.cycle - r.t_grant > longint'(r.count) + 2 + 64) begin
        sb.fail("reservation response too late");
      end
      @(negedge vif.clk);
      vif.res_rsp_ready = 1'b0;
      order.push_back(r);
      r.done = 1'b1;
    end
  endtask

  task lookup(int port, int slot, output int nxt);
    longint unsigned t_gnt;
    nxt_lock[port].get(1);
    @(negedge vif.clk);
    vif.nxt_slot[port]  = idn_pkg::idn_slot_t'(slot);
    vif.nxt_valid[port] = 1'b1;
    do @(posedge vif.clk); while (!vif.nxt_ready[port]);
    t_gnt = vif.cycle;
    @(negedge vif.clk);
    vif.nxt_valid[port] = 1'b0;
    do @(posedge vif.clk); while (!vif.nxt_rsp_valid[port]);
    if (vif.cycle - t_gnt != NXT_LAT) begin
      sb.fail($sformatf("lookup latency %0d on port %0d", vif.cycle - t_gnt, port));
    end
    nxt = int'(vif.nxt_rsp[port]);
    nxt_lock[port].put(1);
  endtask

  // Follow a chain of count slots from head; every slot is taken by owner who.
  task walk(int port, int head, int count, bit prog, int who, ref int slots[$]);
    int s;
    int n;
    s = head;
    slots.delete();
    for (int k = 0; k < count; k++) begin
      sb.take(s, who, prog);
      slots.push_back(s);
      if (k + 1 < count) begin
        lookup(port, s, n);
        s = n;
      end
    end
  endtask

  // Release a whole chain (walked before by owner who, slots in chain order) through the
  // release port. Only while no other free traffic runs: the free count must grow by the
  // chain length within 8 cycles per slot, and then the slots are back in the model.
  task release_chain(int who, ref int slots[$]);
    int cnt0;
    longint unsigned t0;
    @(negedge vif.clk);
    cnt0              = int'(vif.free_count);
    vif.rel.head_slot = idn_pkg::idn_slot_t'(slots[0]);
    vif.rel.count     = (idn_pkg::IDN_SECT_W + 1)'(slots.size());
    vif.rel_valid     = 1'b1;
    do @(posedge vif.clk); while (!vif.rel_ready);
    @(negedge vif.clk);
    vif.rel_valid = 1'b0;
    t0 = vif.cycle;
    while (int'(vif.free_count) != cnt0 + slots.size()) begin
      @(posedge vif.clk);
      if (int'(vif.free_count) > cnt0 + slots.size()) sb.fail("release freed too many slots");
      if (vif.cycle - t0 > 8 * slots.size() + 8) sb.fail("release too slow");
    end
    foreach (slots[i]) sb.give_back(slots[i], who);
  endtask

  task free(int port, int slot, int who);
    free_lock[port].get(1);
    @(negedge vif.clk);
    vif.free[port].slot  = idn_pkg::idn_slot_t'(slot);
    vif.free[port].prog  = sb.prog_of[slot];
    vif.free_valid[port] = 1'b1;
    do @(posedge vif.clk); while (!vif.free_ready[port]);
    sb.give_back(slot, who);
    @(negedge vif.clk);
    vif.free_valid[port] = 1'b0;
    free_lock[port].put(1);
  endtask
endclass
