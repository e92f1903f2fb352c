// =============================================================================
// tq_puppi_acc.v : per-neutral saturating sum of pair terms
// =============================================================================
`include "tq_defs.vh"

module tq_puppi_acc (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [`TQ_ACC_W-1:0] term0,
    input  wire [`TQ_ACC_W-1:0] term1,
    input  wire [`TQ_ACC_W-1:0] term2,
    input  wire                 load,
    input  wire                 add,
    output wire [`TQ_ACC_W-1:0] acc
);

  localparam SUM_W = `TQ_ACC_W + 2;
  localparam [`TQ_ACC_W-1:0] ACC_MAX = {`TQ_ACC_W{1'b1}};

  reg  [`TQ_ACC_W-1:0] sum_reg;
  reg  [`TQ_ACC_W-1:0] acc_reg;

  wire [    SUM_W-1:0] sum_next;
  wire [  `TQ_ACC_W:0] acc_next;

  // Three lanes
  assign sum_next = {2'b00, term0} + {2'b00, term1} + {2'b00, term2};

  always @(posedge clk) begin
    sum_reg <= (|sum_next[SUM_W-1:`TQ_ACC_W]) ? ACC_MAX : sum_next[`TQ_ACC_W-1:0];
  end

  // Accumulate
  assign acc_next = {1'b0, acc_reg} + {1'b0, sum_reg};

  // Cleared by reset although every region loads it first. The netlist
  // merges the load and the saturating add into shared gates, and an unknown
  // power-up value would leak through them into the first region's sum.
  always @(posedge clk) begin
    if (!rst_n) acc_reg <= {`TQ_ACC_W{1'b0}};
    else if (load) acc_reg <= sum_reg;
    else if (add) acc_reg <= acc_next[`TQ_ACC_W] ? ACC_MAX : acc_next[`TQ_ACC_W-1:0];
  end

  assign acc = acc_reg;

endmodule
