// cells_scoreboard: in-order expected-value queue for FIFO-like cells.
// Function: push() records a word accepted at the input; check() compares a word leaving
//   the output with the oldest recorded one and reports a mismatch through cells_test_ctrl.
class cells_scoreboard #(
    type T = logic
);
  string       tag;
  T            q     [$];
  int unsigned pushed     = 0;
  int unsigned popped     = 0;

  function new(string tag);
    this.tag = tag;
  endfunction

  function void push(T d);
    q.push_back(d);
    pushed++;
  endfunction

  function void check(T d);
    T exp;
    if (q.size() == 0) begin
      cells_test_ctrl::error($sformatf("%s: output %0h with nothing expected", tag, d));
      return;
    end
    exp = q.pop_front();
    popped++;
    if (d !== exp) begin
      cells_test_ctrl::error($sformatf("%s: output %0h, expected %0h", tag, d, exp));
    end
  endfunction

  function int unsigned size();
    return q.size();
  endfunction

  function void clear();
    q.delete();
  endfunction
endclass
