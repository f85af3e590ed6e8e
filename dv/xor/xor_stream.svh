// xor_stream: driver of one accumulate stream.
// Function: sends the words queued by the test in order, with idle_pct percent idle cycles
//   between words, holding each word until the engine accepts it; the model is updated at
//   the handshake. Counts the words sent, the cycles a valid word waited (stall) and the
//   cycles of the first and the last handshake.
class xor_stream;
  virtual idn_xor_if vif;
  xor_model          model;
  int unsigned       id;
  int unsigned       idle_pct;
  xor_item_t         q         [$];
  longint unsigned   sent;
  longint unsigned   stalls;
  longint unsigned   first_cyc;
  longint unsigned   last_cyc;

  function new(virtual idn_xor_if vif, xor_model model, int unsigned id);
    this.vif   = vif;
    this.model = model;
    this.id    = id;
    idle_pct   = 0;
  endfunction

  function void idle();
    vif.sw_valid[id] = 1'b0;
    vif.sw[id]       = '0;
    vif.sw_data[id]  = '0;
  endfunction

  function void flush();
    q.delete();
    sent   = 0;
    stalls = 0;
  endfunction

  function bit empty();
    return q.size() == 0;
  endfunction

  // Queues one member page: every sector index, every word, the last word flagged.
  function void page(int unsigned ctx);
    for (int s = 0; s < SECTS; s++) begin
      for (int w = 0; w < DWORDS; w++) begin
        xor_item_t it;
        it.ctx  = ctx;
        it.sect = s;
        it.word = w;
        it.last = (s == SECTS - 1) && (w == DWORDS - 1);
        it.data = rand_word();
        q.push_back(it);
      end
    end
  endfunction

  task run();
    xor_item_t it;
    @(negedge vif.clk);
    forever begin
      if (q.size() == 0 || ($urandom_range(99) < idle_pct)) begin
        idle();
        @(negedge vif.clk);
        continue;
      end
      it               = q.pop_front();
      vif.sw[id].ctx   = idn_pkg::IDN_XCTX_W'(it.ctx);
      vif.sw[id].sect  = idn_pkg::idn_sect_t'(it.sect);
      vif.sw[id].word  = idn_pkg::IDN_BWORD_W'(it.word);
      vif.sw[id].last  = it.last;
      vif.sw_data[id]  = it.data;
      vif.sw_valid[id] = 1'b1;
      forever begin
        @(posedge vif.clk);
        if (vif.sw_ready[id]) break;
        stalls++;
      end
      if (sent == 0) first_cyc = vif.cycle;
      last_cyc = vif.cycle;
      sent++;
      model.acc(it);
      @(negedge vif.clk);
    end
  endtask
endclass
