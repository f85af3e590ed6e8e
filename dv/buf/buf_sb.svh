// buf_sb: scoreboard of slot ownership, free count and program quota.
// Function: records which owner holds every slot (taken when a chain is walked, returned at
//   the free handshake), the slots granted but not yet walked, and the program slots held.
//   Any slot handed out twice, freed while not held, or any grant beyond the free slots or
//   the program quota fails the test.
class buf_sb;
  string name;
  int    owner                                             [N_SLOTS];  // -1: in the free list
  bit    prog_of                                           [N_SLOTS];
  int    n_owned;
  int    n_pending;  // granted, not yet taken by a walk
  int    prog_held;  // program slots granted and not freed
  int    quota;

  function new(string name);
    this.name = name;
    reset();
  endfunction

  function void reset();
    foreach (owner[i]) owner[i] = -1;
    n_owned   = 0;
    n_pending = 0;
    prog_held = 0;
  endfunction

  function void fail(string reason);
    $display("IDN-TEST FAIL %s %s", name, reason);
    $fatal(1, reason);
  endfunction

  function int unsigned free_slots();
    return N_SLOTS - n_owned - n_pending;
  endfunction

  function bit fits(int count, bit prog);
    return (count <= free_slots()) && (!prog || (prog_held + count <= quota));
  endfunction

  // Called at the grant of a reservation.
  function void grant(int count, bit prog);
    if (count > free_slots()) begin
      fail($sformatf("reservation of %0d granted with %0d slots free", count, free_slots()));
    end
    if (prog && (prog_held + count > quota)) begin
      fail($sformatf(
           "program reservation of %0d granted with %0d held, quota %0d", count, prog_held, quota));
    end
    n_pending += count;
    if (prog) prog_held += count;
  endfunction

  function void take(int slot, int who, bit prog);
    if ((slot < 0) || (slot >= N_SLOTS)) fail($sformatf("slot %0d out of range", slot));
    if (owner[slot] != -1) begin
      fail($sformatf("slot %0d handed to %0d while held by %0d", slot, who, owner[slot]));
    end
    owner[slot]   = who;
    prog_of[slot] = prog;
    n_owned++;
    n_pending--;
  endfunction

  function void give_back(int slot, int who);
    if (owner[slot] != who) begin
      fail($sformatf("slot %0d freed by %0d, held by %0d", slot, who, owner[slot]));
    end
    owner[slot] = -1;
    n_owned--;
    if (prog_of[slot]) prog_held--;
  endfunction
endclass
