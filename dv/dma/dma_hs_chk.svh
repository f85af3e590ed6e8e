// dma_hs_chk: valid/ready rule checker for one output of the DUT.
// Function: once valid is seen without ready, valid must stay high and the payload stable
//   until the transfer (interface chapter, Inter-unit interfaces, handshakes). Keeps the
//   cycle the current payload was first presented.
class dma_hs_chk #(
    type T = logic
);
  dma_sb           sb;
  string           what;
  bit              wait_q;
  T                pay_q;
  longint unsigned pres_cycle;

  function new(dma_sb sb, string what);
    this.sb   = sb;
    this.what = what;
  endfunction

  function void step(bit valid, bit ready, T pay, longint unsigned cyc);
    if (wait_q) begin
      if (!valid) sb.fail($sformatf("%s: valid dropped before ready (valid/ready rule)", what));
      else if (pay !== pay_q) begin
        sb.fail($sformatf("%s: payload changed while waiting for ready (valid/ready rule)", what));
      end
    end
    if (valid && !wait_q) pres_cycle = cyc;
    wait_q = valid && !ready;
    pay_q  = pay;
  endfunction

  function void reset();
    wait_q = 1'b0;
  endfunction
endclass
