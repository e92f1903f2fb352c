// =============================================================================
// tq_puppi_fin.v : neutral weight and weighted pT
// =============================================================================
`include "tq_defs.vh"

module tq_puppi_fin #(
    parameter IRMS_W = 8
) (
    input  wire                            clk,
    input  wire [           `TQ_ACC_W-1:0] acc,
    input  wire [            `TQ_NE_W-1:0] rec,
    input  wire                            row,
    input  wire [          `TQ_GETA_W-2:0] eta_fwd,
    input  wire [         `TQ_ALPHA_W-1:0] c_med,
    input  wire [              IRMS_W-1:0] c_irms,
    input  wire [            `TQ_PT_W-1:0] c_ptcut,
    input  wire [         `TQ_ALPHA_W-1:0] f_med,
    input  wire [              IRMS_W-1:0] f_irms,
    input  wire [            `TQ_PT_W-1:0] f_ptcut,
    input  wire [`TQ_CDF_N*`TQ_CDF_EW-1:0] cdf,
    output wire [            `TQ_NE_W-1:0] rec_out
);

  `include "tq_log2_rom.vh"

  localparam ACC_W = `TQ_ACC_W;
  localparam EXP_W = 6;
  localparam FRAC_W = 6;
  localparam LOG_W = 7;
  localparam ALPHA_W = `TQ_ALPHA_W;
  localparam DIFF_W = ALPHA_W + 1;
  localparam X_W = ALPHA_W + IRMS_W - `TQ_ALPHA_FRAC;
  localparam SEG_W = 4;
  localparam W_W = `TQ_W_W;
  localparam CDF_EW = `TQ_CDF_EW;
  localparam PT_W = `TQ_PT_W;
  localparam LOC_W = `TQ_LOC_W;
  localparam GETA_W = `TQ_GETA_W;
  localparam signed [GETA_W-1:0] ETA_CTR0 = `TQ_ETA_CTR0;
  localparam signed [GETA_W-1:0] ETA_CTR1 = `TQ_ETA_CTR1;
  localparam [DIFF_W-1:0] ALPHA_BIAS = `TQ_ACC_FRAC << `TQ_ALPHA_FRAC;
  localparam [SEG_W:0] CDF_LAST = `TQ_CDF_N - 1;
  localparam SLOPE_W = CDF_EW + 1;
  localparam PROD_W = SLOPE_W + SEG_W + 1;

  // ---------------------------------------------------------------------------
  // F1: exponent and forward test
  // ---------------------------------------------------------------------------
  reg  [   ACC_W-1:0] acc1_reg;
  reg  [   EXP_W-1:0] exp1_reg;
  reg                 zero1_reg;
  reg                 fwd1_reg;
  reg  [`TQ_NE_W-1:0] rec1_reg;

  wire [   EXP_W-1:0] exp_a;
  wire [   LOC_W-1:0] leta;
  wire [  GETA_W-1:0] geta;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  GETA_W-1:0] geta_abs;
  /* verilator lint_on UNUSEDSIGNAL */

  tq_puppi_msb #(
      .WIDTH  (ACC_W),
      .INDEX_W(EXP_W)
  ) u_msb (
      .value(acc),
      .index(exp_a)
  );

  assign leta     = rec[`TQ_NE_ETA];
  assign geta     = {{(GETA_W - LOC_W) {leta[LOC_W-1]}}, leta} + (row ? ETA_CTR1 : ETA_CTR0);
  assign geta_abs = geta[GETA_W-1] ? -geta : geta;

  always @(posedge clk) begin
    acc1_reg  <= acc;
    exp1_reg  <= exp_a;
    zero1_reg <= (acc == {ACC_W{1'b0}});
    fwd1_reg  <= (geta_abs[GETA_W-2:0] >= eta_fwd);
    rec1_reg  <= rec;
  end

  // ---------------------------------------------------------------------------
  // F2: mantissa index and parameter set
  // ---------------------------------------------------------------------------
  reg  [  FRAC_W-1:0] frac2_reg;
  reg  [   EXP_W-1:0] exp2_reg;
  reg  [ ALPHA_W-1:0] med2_reg;
  reg  [  IRMS_W-1:0] irms2_reg;
  reg                 kill2_reg;
  reg  [`TQ_NE_W-1:0] rec2_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [   ACC_W-1:0] norm_a;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    PT_W-1:0] ptcut;

  assign norm_a = acc1_reg << (ACC_W - 1 - exp1_reg);
  assign ptcut  = fwd1_reg ? f_ptcut : c_ptcut;

  always @(posedge clk) begin
    frac2_reg <= norm_a[ACC_W-2-:FRAC_W];
    exp2_reg  <= exp1_reg;
    med2_reg  <= fwd1_reg ? f_med : c_med;
    irms2_reg <= fwd1_reg ? f_irms : c_irms;
    kill2_reg <= zero1_reg | (rec1_reg[`TQ_NE_PT] < ptcut);
    rec2_reg  <= rec1_reg;
  end

  // ---------------------------------------------------------------------------
  // F3: log2 ROM
  // ---------------------------------------------------------------------------
  reg [   LOG_W-1:0] log3_reg;
  reg [   EXP_W-1:0] exp3_reg;
  reg [ ALPHA_W-1:0] med3_reg;
  reg [  IRMS_W-1:0] irms3_reg;
  reg                kill3_reg;
  reg [`TQ_NE_W-1:0] rec3_reg;

  always @(posedge clk) begin
    log3_reg  <= tq_log2_rom(frac2_reg);
    exp3_reg  <= exp2_reg;
    med3_reg  <= med2_reg;
    irms3_reg <= irms2_reg;
    kill3_reg <= kill2_reg;
    rec3_reg  <= rec2_reg;
  end

  // ---------------------------------------------------------------------------
  // F4: alpha
  // ---------------------------------------------------------------------------
  reg [  DIFF_W-1:0] alpha4_reg;
  reg [ ALPHA_W-1:0] med4_reg;
  reg [  IRMS_W-1:0] irms4_reg;
  reg                kill4_reg;
  reg [`TQ_NE_W-1:0] rec4_reg;

  always @(posedge clk) begin
    alpha4_reg <= {1'b0, exp3_reg, {`TQ_ALPHA_FRAC{1'b0}}} - ALPHA_BIAS
                + {{(DIFF_W - LOG_W) {1'b0}}, log3_reg};
    med4_reg <= med3_reg;
    irms4_reg <= irms3_reg;
    kill4_reg <= kill3_reg;
    rec4_reg <= rec3_reg;
  end

  // ---------------------------------------------------------------------------
  // F5: distance from the median
  // ---------------------------------------------------------------------------
  reg  [ ALPHA_W-1:0] diff5_reg;
  reg  [  IRMS_W-1:0] irms5_reg;
  reg                 kill5_reg;
  reg  [`TQ_NE_W-1:0] rec5_reg;

  wire [  DIFF_W-1:0] diff;

  assign diff = alpha4_reg - {med4_reg[ALPHA_W-1], med4_reg};

  always @(posedge clk) begin
    diff5_reg <= diff[ALPHA_W-1:0];
    irms5_reg <= irms4_reg;
    kill5_reg <= kill4_reg | diff[DIFF_W-1] | (diff == {DIFF_W{1'b0}});
    rec5_reg  <= rec4_reg;
  end

  // ---------------------------------------------------------------------------
  // F6: scale by the inverse RMS
  // ---------------------------------------------------------------------------
  reg  [           X_W-1:0] x6_reg;
  reg                       kill6_reg;
  reg  [      `TQ_NE_W-1:0] rec6_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [ALPHA_W+IRMS_W-1:0] scaled;
  /* verilator lint_on UNUSEDSIGNAL */

  assign scaled = diff5_reg * irms5_reg;

  always @(posedge clk) begin
    x6_reg    <= scaled[ALPHA_W+IRMS_W-1:`TQ_ALPHA_FRAC];
    kill6_reg <= kill5_reg;
    rec6_reg  <= rec5_reg;
  end

  // ---------------------------------------------------------------------------
  // F7: CDF segment
  // ---------------------------------------------------------------------------
  reg  [  CDF_EW-1:0] lo7_reg;
  reg  [  CDF_EW-1:0] hi7_reg;
  reg  [   SEG_W-1:0] step7_reg;
  reg                 kill7_reg;
  reg  [`TQ_NE_W-1:0] rec7_reg;

  wire                beyond;
  wire [     SEG_W:0] seg_lo;
  wire [     SEG_W:0] seg_hi;

  // Past the table both reads take the last entry, so the step adds nothing.
  assign beyond = |x6_reg[X_W-1:2*SEG_W];
  assign seg_lo = beyond ? CDF_LAST : {1'b0, x6_reg[2*SEG_W-1:SEG_W]};
  assign seg_hi = beyond ? CDF_LAST : {1'b0, x6_reg[2*SEG_W-1:SEG_W]} + 1'b1;

  always @(posedge clk) begin
    lo7_reg   <= cdf[seg_lo*CDF_EW+:CDF_EW];
    hi7_reg   <= cdf[seg_hi*CDF_EW+:CDF_EW];
    step7_reg <= beyond ? {SEG_W{1'b0}} : x6_reg[SEG_W-1:0];
    kill7_reg <= kill6_reg;
    rec7_reg  <= rec6_reg;
  end

  // ---------------------------------------------------------------------------
  // F8: interpolation product
  // ---------------------------------------------------------------------------
  reg         [  PROD_W-1:0] prod8_reg;
  reg         [  CDF_EW-1:0] lo8_reg;
  reg                        kill8_reg;
  reg         [`TQ_NE_W-1:0] rec8_reg;

  wire signed [ SLOPE_W-1:0] slope;

  // A decreasing table gives a negative slope; the product is signed so the
  // shift below floors exactly as the model does.
  assign slope = $signed({1'b0, hi7_reg}) - $signed({1'b0, lo7_reg});

  always @(posedge clk) begin
    prod8_reg <= slope * $signed({1'b0, step7_reg});
    lo8_reg   <= lo7_reg;
    kill8_reg <= kill7_reg;
    rec8_reg  <= rec7_reg;
  end

  // ---------------------------------------------------------------------------
  // F9: weight
  // ---------------------------------------------------------------------------
  reg  [     W_W-1:0] weight9_reg;
  reg  [`TQ_NE_W-1:0] rec9_reg;

  wire [  PROD_W-1:0] delta;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  PROD_W-1:0] weight_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign delta      = $signed(prod8_reg) >>> SEG_W;
  assign weight_sum = {{(PROD_W - CDF_EW) {1'b0}}, lo8_reg} + delta;

  always @(posedge clk) begin
    weight9_reg <= kill8_reg ? {W_W{1'b0}} : weight_sum[W_W-1:0];
    rec9_reg    <= rec8_reg;
  end

  // ---------------------------------------------------------------------------
  // F10: weighted pT
  // ---------------------------------------------------------------------------
  reg  [    PT_W-1:0] pt10_reg;
  reg  [     W_W-1:0] weight10_reg;
  reg  [`TQ_NE_W-1:0] rec10_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [PT_W+W_W-1:0] pt_product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pt_product = rec9_reg[`TQ_NE_PT] * weight9_reg;

  always @(posedge clk) begin
    pt10_reg     <= pt_product[PT_W+W_W-1:W_W];
    weight10_reg <= weight9_reg;
    rec10_reg    <= rec9_reg;
  end

  // ---------------------------------------------------------------------------
  // F11: output record
  // ---------------------------------------------------------------------------
  reg [`TQ_NE_W-1:0] rec11_reg;

  always @(posedge clk) begin
    rec11_reg <= rec10_reg;
    if (rec10_reg[`TQ_NE_VALID]) begin
      rec11_reg[`TQ_NE_PT]     <= pt10_reg;
      rec11_reg[`TQ_NE_WEIGHT] <= weight10_reg;
    end
  end

  assign rec_out = rec11_reg;

endmodule
