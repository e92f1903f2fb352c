// =============================================================================
// tq_jm_met_cordic.v : vectoring CORDIC, magnitude and angle
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_met_cordic #(
    parameter FINE_W = 28
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  start,
    input  wire [    FINE_W-1:0] fine_x,
    input  wire [    FINE_W-1:0] fine_y,
    output wire                  valid,
    output wire [`TQJ_MET_W-1:0] magnitude,
    output wire                  magnitude_sat,
    output wire [`TQJ_PHI_W-1:0] angle
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================
  localparam NITER = `TQJ_CORDIC_N;
  localparam FRAC = `TQJ_ANGLE_FRAC;
  localparam MET_W = `TQJ_MET_W;
  localparam PHI_W = `TQJ_PHI_W;

  // The gain of 16 iterations is below 2 and |(x, y)| below sqrt(2) times
  // the input range, so two more bits hold every x and y.
  localparam W = FINE_W + 2;

  // |z| stays below 720 x 256 plus the sum of the table, 286601
  localparam Z_W = 20;
  localparam TURN_W = Z_W - FRAC;

  // gain multiply, x split in two halves
  localparam GAIN_W = 16;
  localparam LOW_W = 15;
  localparam HIGH_W = W - 1 - LOW_W;
  localparam LOW_PROD_W = LOW_W + GAIN_W;
  localparam HIGH_PROD_W = HIGH_W + GAIN_W;
  localparam FULL_W = W - 1 + GAIN_W;
  localparam SCALED_W = FULL_W - `TQJ_GAIN_SHIFT;

  localparam [GAIN_W-1:0] GAIN = `TQJ_CORDIC_GAIN;
  localparam [LOW_PROD_W:0] GAIN_ROUND = 1 << (`TQJ_GAIN_SHIFT - 1);
  localparam [Z_W-1:0] ANGLE_ROUND = 1 << (FRAC - 1);
  localparam signed [Z_W-1:0] ANGLE_HALF = `TQJ_PHI_HALF << FRAC;
  localparam signed [TURN_W-1:0] TURN_HALF = `TQJ_PHI_HALF;
  localparam signed [TURN_W-1:0] TURN_FULL = `TQJ_PHI_PERIOD;

  // round(256 x 720 atan(2^-i) / pi), entry i at [i*Z_W +: Z_W]
  localparam [NITER*Z_W-1:0] ATAN_TABLE = {
    20'd2,
    20'd4,
    20'd7,
    20'd14,
    20'd29,
    20'd57,
    20'd115,
    20'd229,
    20'd458,
    20'd917,
    20'd1833,
    20'd3662,
    20'd7296,
    20'd14373,
    20'd27203,
    20'd46080
  };

  // ===========================================================================
  // P: zero test and half-plane rotation
  // ===========================================================================
  reg                   valid_p_reg;
  reg                   zero_p_reg;
  reg signed  [  W-1:0] x_p_reg;
  reg signed  [  W-1:0] y_p_reg;
  reg signed  [Z_W-1:0] z_p_reg;

  wire signed [  W-1:0] fine_x_wide;
  wire signed [  W-1:0] fine_y_wide;

  assign fine_x_wide = {{(W - FINE_W) {fine_x[FINE_W-1]}}, fine_x};
  assign fine_y_wide = {{(W - FINE_W) {fine_y[FINE_W-1]}}, fine_y};

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_p_reg <= 1'b0;
    end else begin
      valid_p_reg <= start;
    end
  end

  always @(posedge clk) begin
    zero_p_reg <= (fine_x == {FINE_W{1'b0}}) && (fine_y == {FINE_W{1'b0}});
    if (fine_x[FINE_W-1]) begin
      x_p_reg <= -fine_x_wide;
      y_p_reg <= -fine_y_wide;
      z_p_reg <= fine_y[FINE_W-1] ? -ANGLE_HALF : ANGLE_HALF;
    end else begin
      x_p_reg <= fine_x_wide;
      y_p_reg <= fine_y_wide;
      z_p_reg <= {Z_W{1'b0}};
    end
  end

  // ===========================================================================
  // C0 to C15: one iteration per stage
  // ===========================================================================
  // stage i reads entry i and writes entry i + 1
  wire [(NITER+1)*W-1:0] x_stage;
  wire [(NITER+1)*W-1:0] y_stage;
  wire [(NITER+1)*Z_W-1:0] z_stage;
  wire [NITER:0] valid_stage;
  wire [NITER:0] zero_stage;

  assign x_stage[0+:W]   = x_p_reg;
  assign y_stage[0+:W]   = y_p_reg;
  assign z_stage[0+:Z_W] = z_p_reg;
  assign valid_stage[0]  = valid_p_reg;
  assign zero_stage[0]   = zero_p_reg;

  genvar i;
  generate
    for (i = 0; i < NITER; i = i + 1) begin : g_iter
      localparam [Z_W-1:0] STEP = ATAN_TABLE[i*Z_W+:Z_W];

      reg                   valid_reg;
      reg                   zero_reg;
      reg signed  [  W-1:0] x_reg;
      reg signed  [  W-1:0] y_reg;
      reg signed  [Z_W-1:0] z_reg;

      wire signed [  W-1:0] x_in;
      wire signed [  W-1:0] y_in;
      wire signed [Z_W-1:0] z_in;
      wire signed [  W-1:0] x_shift;
      wire signed [  W-1:0] y_shift;

      assign x_in    = x_stage[i*W+:W];
      assign y_in    = y_stage[i*W+:W];
      assign z_in    = z_stage[i*Z_W+:Z_W];
      assign x_shift = x_in >>> i;
      assign y_shift = y_in >>> i;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= valid_stage[i];
        end
      end

      always @(posedge clk) begin
        zero_reg <= zero_stage[i];
        if (!y_in[W-1]) begin
          x_reg <= x_in + y_shift;
          y_reg <= y_in - x_shift;
          z_reg <= z_in + STEP;
        end else begin
          x_reg <= x_in - y_shift;
          y_reg <= y_in + x_shift;
          z_reg <= z_in - STEP;
        end
      end

      assign x_stage[(i+1)*W+:W]     = x_reg;
      assign y_stage[(i+1)*W+:W]     = y_reg;
      assign z_stage[(i+1)*Z_W+:Z_W] = z_reg;
      assign valid_stage[i+1]        = valid_reg;
      assign zero_stage[i+1]         = zero_reg;
    end
  endgenerate

  // ===========================================================================
  // G1: gain products and angle rounding
  // ===========================================================================
  reg                          valid_g1_reg;
  reg                          zero_g1_reg;
  reg        [ LOW_PROD_W-1:0] low_g1_reg;
  reg        [HIGH_PROD_W-1:0] high_g1_reg;
  reg signed [     TURN_W-1:0] turn_g1_reg;

  // x never goes negative, so its sign bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [          W-1:0] x_final;
  wire       [          W-1:0] y_final;
  wire       [        Z_W-1:0] z_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign x_final   = x_stage[NITER*W+:W];
  assign y_final   = y_stage[NITER*W+:W];
  assign z_rounded = z_stage[NITER*Z_W+:Z_W] + ANGLE_ROUND;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_g1_reg <= 1'b0;
    end else begin
      valid_g1_reg <= valid_stage[NITER];
    end
  end

  always @(posedge clk) begin
    zero_g1_reg <= zero_stage[NITER];
    low_g1_reg  <= x_final[LOW_W-1:0] * GAIN;
    high_g1_reg <= x_final[W-2:LOW_W] * GAIN;
    turn_g1_reg <= z_rounded[Z_W-1:FRAC];
  end

  // ===========================================================================
  // G2: magnitude rounding term and angle wrap
  // ===========================================================================
  reg                          valid_g2_reg;
  reg                          zero_g2_reg;
  reg        [   LOW_PROD_W:0] low_g2_reg;
  reg        [HIGH_PROD_W-1:0] high_g2_reg;
  reg signed [      PHI_W-1:0] angle_g2_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [     TURN_W-1:0] turn_wrapped;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    if (turn_g1_reg >= TURN_HALF) begin
      turn_wrapped = turn_g1_reg - TURN_FULL;
    end else if (turn_g1_reg < -TURN_HALF) begin
      turn_wrapped = turn_g1_reg + TURN_FULL;
    end else begin
      turn_wrapped = turn_g1_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_g2_reg <= 1'b0;
    end else begin
      valid_g2_reg <= valid_g1_reg;
    end
  end

  always @(posedge clk) begin
    zero_g2_reg  <= zero_g1_reg;
    low_g2_reg   <= {1'b0, low_g1_reg} + GAIN_ROUND;
    high_g2_reg  <= high_g1_reg;
    angle_g2_reg <= turn_wrapped[PHI_W-1:0];
  end

  // ===========================================================================
  // G3: scaled magnitude
  // ===========================================================================
  reg                 valid_g3_reg;
  reg                 zero_g3_reg;
  reg  [SCALED_W-1:0] scaled_g3_reg;
  reg  [   PHI_W-1:0] angle_g3_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [  FULL_W-1:0] full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign full = {high_g2_reg, {LOW_W{1'b0}}} + {{(FULL_W - LOW_PROD_W - 1) {1'b0}}, low_g2_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_g3_reg <= 1'b0;
    end else begin
      valid_g3_reg <= valid_g2_reg;
    end
  end

  always @(posedge clk) begin
    zero_g3_reg   <= zero_g2_reg;
    scaled_g3_reg <= full[FULL_W-1:`TQJ_GAIN_SHIFT];
    angle_g3_reg  <= angle_g2_reg;
  end

  // ===========================================================================
  // G4: saturation and the zero vector
  // ===========================================================================
  reg              valid_g4_reg;
  reg  [MET_W-1:0] magnitude_g4_reg;
  reg              sat_g4_reg;
  reg  [PHI_W-1:0] angle_g4_reg;

  wire             over;

  assign over = |scaled_g3_reg[SCALED_W-1:MET_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_g4_reg <= 1'b0;
    end else begin
      valid_g4_reg <= valid_g3_reg;
    end
  end

  always @(posedge clk) begin
    if (zero_g3_reg) begin
      magnitude_g4_reg <= {MET_W{1'b0}};
      sat_g4_reg       <= 1'b0;
      angle_g4_reg     <= {PHI_W{1'b0}};
    end else begin
      magnitude_g4_reg <= over ? {MET_W{1'b1}} : scaled_g3_reg[MET_W-1:0];
      sat_g4_reg       <= over;
      angle_g4_reg     <= angle_g3_reg;
    end
  end

  assign valid         = valid_g4_reg;
  assign magnitude     = magnitude_g4_reg;
  assign magnitude_sat = sat_g4_reg;
  assign angle         = angle_g4_reg;

endmodule
