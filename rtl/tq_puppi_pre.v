// =============================================================================
// tq_puppi_pre.v : charged pT squared, exponent and mantissa
// =============================================================================
`include "tq_defs.vh"

module tq_puppi_pre #(
    parameter EXP_W  = 5,
    parameter MANT_W = 8
) (
    input  wire                clk,
    input  wire [`TQ_PT_W-1:0] ch_pt,
    output wire [   EXP_W-1:0] exp_q,
    output wire [  MANT_W-1:0] mant_q
);

  localparam Q_W = 2 * `TQ_PT_W;

  reg  [   Q_W-1:0] q_reg;
  reg  [ EXP_W-1:0] exp_reg;
  reg  [MANT_W-1:0] mant_reg;
  reg  [ EXP_W-1:0] exp_d1_reg;
  reg  [MANT_W-1:0] mant_d1_reg;
  reg  [MANT_W-1:0] mant_d2_reg;

  wire [ EXP_W-1:0] exp_next;
  // only the top bits of the normalized square are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   Q_W-1:0] norm_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Square
  always @(posedge clk) begin
    q_reg <= ch_pt * ch_pt;
  end

  // Normalize
  tq_puppi_msb #(
      .WIDTH  (Q_W),
      .INDEX_W(EXP_W)
  ) u_msb (
      .value(q_reg),
      .index(exp_next)
  );

  assign norm_q = q_reg << (Q_W - 1 - exp_next);

  always @(posedge clk) begin
    exp_reg  <= exp_next;
    mant_reg <= norm_q[Q_W-1-:MANT_W];
  end

  // Align with the pair engine stages
  always @(posedge clk) begin
    exp_d1_reg  <= exp_reg;
    mant_d1_reg <= mant_reg;
    mant_d2_reg <= mant_d1_reg;
  end

  assign exp_q  = exp_d1_reg;
  assign mant_q = mant_d2_reg;

endmodule
