// =============================================================================
// tq_puppi_pair.v : one neutral-charged pair term
// =============================================================================
`include "tq_defs.vh"

module tq_puppi_pair #(
    parameter EXP_Q_W = 5,
    parameter MANT_W  = 8
) (
    input  wire                 clk,
    input  wire [`TQ_LOC_W-1:0] ne_eta,
    input  wire [`TQ_LOC_W-1:0] ne_phi,
    input  wire                 ne_valid,
    input  wire [`TQ_LOC_W-1:0] ch_eta,
    input  wire [`TQ_LOC_W-1:0] ch_phi,
    input  wire                 ch_ok,
    input  wire [`TQ_DR2_W-2:0] rmin_sq,
    input  wire [`TQ_DR2_W-2:0] rmax_sq,
    input  wire [  EXP_Q_W-1:0] exp_q,
    input  wire [   MANT_W-1:0] mant_q,
    output wire [`TQ_ACC_W-1:0] term
);

  `include "tq_recip_rom.vh"

  localparam DELTA_W = `TQ_LOC_W + 1;
  localparam CLAMP_W = `TQ_CONE_W;
  localparam DR2_W = `TQ_DR2_W;
  localparam FRAC_W = 6;
  localparam EXP_D_W = 4;
  localparam RECIP_W = 8;
  localparam PROD_W = 16;
  // The term is P * 2^(exp_q - exp_d - 3). It is formed as a left shift by
  // exp_q - exp_d - 3 + SHIFT_BIAS and a right shift of SHIFT_BIAS, so one
  // shifter covers both directions. exp_q never exceeds 27 (14-bit pT).
  localparam SHIFT_BIAS = 17;
  localparam SHIFT_W = 6;
  localparam [SHIFT_W-1:0] SHIFT_OFFSET = SHIFT_BIAS - 3;
  localparam SHIFT_MAX = 2 * `TQ_PT_W - 1 + SHIFT_BIAS - 3;
  localparam WIDE_W = PROD_W + SHIFT_MAX;
  localparam [DELTA_W-1:0] CLAMP_MAX = `TQ_DR_CLAMP;
  localparam [`TQ_ACC_W-1:0] ACC_MAX = {`TQ_ACC_W{1'b1}};

  // ---------------------------------------------------------------------------
  // E1: clamped distances
  // ---------------------------------------------------------------------------
  reg  [CLAMP_W-1:0] deta_reg;
  reg  [CLAMP_W-1:0] dphi_reg;
  reg                ok1_reg;

  wire [DELTA_W-1:0] deta_raw;
  wire [DELTA_W-1:0] dphi_raw;
  wire [DELTA_W-1:0] deta_abs;
  wire [DELTA_W-1:0] dphi_abs;

  assign deta_raw = {ne_eta[`TQ_LOC_W-1], ne_eta} - {ch_eta[`TQ_LOC_W-1], ch_eta};
  assign dphi_raw = {ne_phi[`TQ_LOC_W-1], ne_phi} - {ch_phi[`TQ_LOC_W-1], ch_phi};
  assign deta_abs = deta_raw[DELTA_W-1] ? -deta_raw : deta_raw;
  assign dphi_abs = dphi_raw[DELTA_W-1] ? -dphi_raw : dphi_raw;

  always @(posedge clk) begin
    deta_reg <= (deta_abs > CLAMP_MAX) ? CLAMP_MAX[CLAMP_W-1:0] : deta_abs[CLAMP_W-1:0];
    dphi_reg <= (dphi_abs > CLAMP_MAX) ? CLAMP_MAX[CLAMP_W-1:0] : dphi_abs[CLAMP_W-1:0];
    ok1_reg  <= ne_valid & ch_ok;
  end

  // ---------------------------------------------------------------------------
  // E2: dR2
  // ---------------------------------------------------------------------------
  reg [DR2_W-1:0] dr2_reg;
  reg             ok2_reg;

  always @(posedge clk) begin
    dr2_reg <= deta_reg * deta_reg + dphi_reg * dphi_reg;
    ok2_reg <= ok1_reg;
  end

  // ---------------------------------------------------------------------------
  // E3: cone test and dR2 exponent and fraction
  // ---------------------------------------------------------------------------
  reg                in3_reg;
  reg  [EXP_D_W-1:0] exp_d3_reg;
  reg  [ FRAC_W-1:0] frac3_reg;

  wire [EXP_D_W-1:0] exp_d;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  DR2_W-1:0] norm_d;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               in_cone;

  tq_puppi_msb #(
      .WIDTH  (DR2_W),
      .INDEX_W(EXP_D_W)
  ) u_msb (
      .value(dr2_reg),
      .index(exp_d)
  );

  assign norm_d = dr2_reg << (DR2_W - 1 - exp_d);

  // A zero distance never gives a term, even with R_pmin at 0.
  assign in_cone = ok2_reg && (dr2_reg != {DR2_W{1'b0}})
                 && ({1'b0, rmin_sq} <= dr2_reg) && (dr2_reg <= {1'b0, rmax_sq});

  always @(posedge clk) begin
    in3_reg    <= in_cone;
    exp_d3_reg <= exp_d;
    frac3_reg  <= norm_d[DR2_W-2-:FRAC_W];
  end

  // ---------------------------------------------------------------------------
  // E4: reciprocal ROM and shift
  // ---------------------------------------------------------------------------
  reg [RECIP_W-1:0] recip4_reg;
  reg [SHIFT_W-1:0] shift4_reg;
  reg               in4_reg;

  always @(posedge clk) begin
    recip4_reg <= tq_recip_rom(frac3_reg);
    shift4_reg <= {1'b0, exp_q} + SHIFT_OFFSET - {2'b00, exp_d3_reg};
    in4_reg    <= in3_reg;
  end

  // ---------------------------------------------------------------------------
  // E5: mantissa product
  // ---------------------------------------------------------------------------
  reg [ PROD_W-1:0] prod5_reg;
  reg [SHIFT_W-1:0] shift5_reg;
  reg               in5_reg;

  always @(posedge clk) begin
    prod5_reg  <= mant_q * recip4_reg;
    shift5_reg <= shift4_reg;
    in5_reg    <= in4_reg;
  end

  // ---------------------------------------------------------------------------
  // E6: scale and saturate
  // ---------------------------------------------------------------------------
  reg  [`TQ_ACC_W-1:0] term6_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [   WIDE_W-1:0] wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 over;

  assign wide = {{(WIDE_W - PROD_W) {1'b0}}, prod5_reg} << shift5_reg;
  assign over = |wide[WIDE_W-1:`TQ_ACC_W+SHIFT_BIAS];

  always @(posedge clk) begin
    if (!in5_reg) term6_reg <= {`TQ_ACC_W{1'b0}};
    else if (over) term6_reg <= ACC_MAX;
    else term6_reg <= wide[`TQ_ACC_W+SHIFT_BIAS-1:SHIFT_BIAS];
  end

  assign term = term6_reg;

endmodule
