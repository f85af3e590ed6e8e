// buf_cli_agent: one buffer client port: random writes and reads of its own slots.
// Function: keeps a model of the words it wrote; issues a random mix of writes and reads
//   (reads only of words written), with random idle cycles between requests so the bank
//   arbiters see changing contention. Each read's expected data is taken from the model at
//   its grant, and the response must arrive exactly RD_LAT cycles after the grant, in
//   request order. Writes and reads may go to any word, so a read right behind a write to
//   the same word checks the write-before-read ordering of one bank.
class buf_cli_agent;
  virtual idn_buf_if vif;
  buf_sb             sb;
  int                id;
  int                slots                                        [$];
  buf_word_t         model[int];  // key: slot * SLOT_WORDS + word
  buf_word_t         exp_data                                     [$];
  longint unsigned   exp_cycle                                    [$];
  int unsigned       idle_pct;
  int unsigned       reads;
  int unsigned       writes;
  bit                stop_mon;

  function new(virtual idn_buf_if vif, buf_sb sb, int id);
    this.vif      = vif;
    this.sb       = sb;
    this.id       = id;
    this.idle_pct = 30;
  endfunction

  function buf_word_t rand_word();
    buf_word_t w;
    for (int i = 0; i < $bits(buf_word_t) / 32; i++) w[i*32+:32] = $urandom();
    return w;
  endfunction

  // Response monitor: one response per read, at its expected cycle.
  task monitor();
    forever begin
      @(posedge vif.clk);
      if (vif.rsp_valid[id]) begin
        if (exp_data.size() == 0) sb.fail($sformatf("client %0d: response without read", id));
        if (vif.cycle != exp_cycle[0]) begin
          sb.fail(
              $sformatf(
              "client %0d: read response at cycle %0d, expected %0d", id, vif.cycle, exp_cycle[0]));
        end
        if (vif.rsp[id].rdata !== exp_data[0]) begin
          sb.fail($sformatf("client %0d: read data mismatch at cycle %0d", id, vif.cycle));
        end
        void'(exp_data.pop_front());
        void'(exp_cycle.pop_front());
      end else if ((exp_cycle.size() != 0) && (vif.cycle >= exp_cycle[0])) begin
        sb.fail($sformatf("client %0d: read response missing at cycle %0d", id, vif.cycle));
      end
    end
  endtask

  task run(int n_ops);
    int slot;
    int word;
    int key;
    bit we;
    buf_word_t d;
    fork
      monitor();
    join_none
    slot = slots[0];
    word = 0;
    @(negedge vif.clk);
    for (int op = 0; op < n_ops; op++) begin
      while ($urandom_range(
          99
      ) < idle_pct) begin
        vif.req_valid[id] = 1'b0;
        vif.req[id]       = '0;
        @(negedge vif.clk);
      end
      // Half of the requests stream through consecutive words of a slot.
      if ($urandom_range(1) == 1) begin
        word = (word + 1) % SLOT_WORDS;
      end else begin
        slot = slots[$urandom_range(slots.size()-1)];
        word = $urandom_range(SLOT_WORDS - 1);
      end
      key = slot * SLOT_WORDS + word;
      we  = !model.exists(key) || ($urandom_range(1) == 1);
      d   = rand_word();
      vif.req[id].we    = we;
      vif.req[id].slot  = idn_pkg::idn_slot_t'(slot);
      vif.req[id].word  = idn_pkg::IDN_BWORD_W'(word);
      vif.req[id].wdata = d;
      vif.req_valid[id] = 1'b1;
      do @(posedge vif.clk); while (!vif.req_ready[id]);
      if (we) begin
        model[key] = d;
        writes++;
      end else begin
        exp_data.push_back(model[key]);
        exp_cycle.push_back(vif.cycle + RD_LAT);
        reads++;
      end
      @(negedge vif.clk);
    end
    vif.req_valid[id] = 1'b0;
    // Let the last responses return.
    repeat (RD_LAT + 2) @(posedge vif.clk);
    if (exp_data.size() != 0) sb.fail($sformatf("client %0d: responses missing", id));
    disable fork;
  endtask
endclass
