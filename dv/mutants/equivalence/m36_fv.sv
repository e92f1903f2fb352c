// =============================================================================
// m36_fv.sv : counter clear value at the status counter width
// =============================================================================
`include "tq_jm_defs.vh"

// Every input is free on every cycle, rst_n included.
module m36_fv (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic inc
);

  // tq_jm_ctrl builds its status counters at this width
  localparam CNT_W = 32;

  // ===========================================================================
  // Design under proof
  // ===========================================================================
  logic [CNT_W-1:0] value;

  tq_jm_ctrl_count #(
      .CNT_W(CNT_W)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .inc  (inc),
      .value(value)
  );

  // ===========================================================================
  // Clear value of the mutant
  // ===========================================================================
  // The mutant assigns this wider concatenation to count_next on a clear.
  // The assignment keeps its low CNT_W bits, and they must equal the
  // product's own value on every cycle.
  logic [CNT_W-1:0] mutant_next;

  assign mutant_next = {{(CNT_W + 1) {1'b0}}, inc};

  always_comb begin
    if (clear) assert (dut.count_next == mutant_next);
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  always_comb begin
    cover (clear && inc && value != '0);
  end

endmodule
