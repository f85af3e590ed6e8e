// idn_env_if: clocks, resets, interrupts and cycle counters of the top-level testbench.
// The environment drives the two asynchronous resets; the counters run on each clock and
// give the models a common time base (host cycles at 2.0 ns, core cycles at 2.5 ns).
interface idn_env_if (
    input logic clk_host,
    input logic clk_core
);
  logic rst_host_n;
  logic rst_core_n;
  logic irq_cpl;
  logic irq_err;
  logic [15:0] buf_free;  // probe: free slots of the sector buffer (driven by the top)
  longint hcyc;
  longint ccyc;

  initial begin
    hcyc = 0;
    ccyc = 0;
  end

  always @(posedge clk_host) hcyc <= hcyc + 1;
  always @(posedge clk_core) ccyc <= ccyc + 1;
endinterface
