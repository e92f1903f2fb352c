// =============================================================================
// tq_jm_met_lane.v : one candidate lane, signed pT cos and pT sin
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_met_lane #(
    parameter TERM_W = `TQJ_PT_W + `TQJ_TRIG_W + 1
) (
    input  wire                  clk,
    input  wire                  take,
    input  wire [ `TQJ_PT_W-1:0] pt,
    input  wire [`TQJ_PHI_W-1:0] phi,
    output wire [ `TQJ_PT_W-1:0] pt_out,
    output wire [    TERM_W-1:0] term_x,
    output wire [    TERM_W-1:0] term_y
);

  `include "tq_jm_trig_rom.vh"

  localparam PT_W = `TQJ_PT_W;
  localparam PHI_W = `TQJ_PHI_W;
  localparam TRIG_W = `TQJ_TRIG_W;
  localparam PROD_W = PT_W + TRIG_W;
  localparam ANGLE_W = PHI_W + 1;
  localparam INDEX_W = 9;
  localparam PART_W = 8;
  localparam [ANGLE_W-1:0] QUARTER = `TQJ_PHI_QUARTER;
  localparam [ANGLE_W-1:0] HALF = 2 * `TQJ_PHI_QUARTER;
  localparam [ANGLE_W-1:0] THREE_QUARTERS = 3 * `TQJ_PHI_QUARTER;
  localparam [ANGLE_W-1:0] PERIOD = `TQJ_PHI_PERIOD;

  // ===========================================================================
  // D1: phi mod 1440
  // ===========================================================================
  reg  [   PT_W-1:0] pt1_reg;
  reg  [ANGLE_W-1:0] angle1_reg;

  wire [ANGLE_W-1:0] phi_wide;

  assign phi_wide = {phi[PHI_W-1], phi};

  always @(posedge clk) begin
    pt1_reg    <= take ? pt : {PT_W{1'b0}};
    angle1_reg <= phi[PHI_W-1] ? phi_wide + PERIOD : phi_wide;
  end

  // ===========================================================================
  // D2: quadrant and table indices
  // ===========================================================================
  reg  [   PT_W-1:0] pt2_reg;
  reg  [INDEX_W-1:0] cos_index2_reg;
  reg  [INDEX_W-1:0] sin_index2_reg;
  reg                cos_neg2_reg;
  reg                sin_neg2_reg;

  reg  [        1:0] quadrant;
  reg  [ANGLE_W-1:0] base;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ANGLE_W-1:0] offset;
  wire [ANGLE_W-1:0] remainder;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    if (angle1_reg >= THREE_QUARTERS) begin
      quadrant = 2'd3;
      base     = THREE_QUARTERS;
    end else if (angle1_reg >= HALF) begin
      quadrant = 2'd2;
      base     = HALF;
    end else if (angle1_reg >= QUARTER) begin
      quadrant = 2'd1;
      base     = QUARTER;
    end else begin
      quadrant = 2'd0;
      base     = {ANGLE_W{1'b0}};
    end
  end

  // offset is j, remainder is 360 - j
  assign offset    = angle1_reg - base;
  assign remainder = base + QUARTER - angle1_reg;

  always @(posedge clk) begin
    pt2_reg        <= pt1_reg;
    cos_index2_reg <= quadrant[0] ? offset[INDEX_W-1:0] : remainder[INDEX_W-1:0];
    sin_index2_reg <= quadrant[0] ? remainder[INDEX_W-1:0] : offset[INDEX_W-1:0];
    cos_neg2_reg   <= quadrant[1] ^ quadrant[0];
    sin_neg2_reg   <= quadrant[1];
  end

  // ===========================================================================
  // D3: sine table
  // ===========================================================================
  reg  [  PT_W-1:0] pt3_reg;
  reg  [TRIG_W-1:0] cos3_reg;
  reg  [TRIG_W-1:0] sin3_reg;
  reg               cos_neg3_reg;
  reg               sin_neg3_reg;

  // The table comes in two parts of 256 entries, because the flow refuses a
  // ROM above 4,096 bits.
  wire [TRIG_W-1:0] cos_low;
  wire [TRIG_W-1:0] cos_high;
  wire [TRIG_W-1:0] sin_low;
  wire [TRIG_W-1:0] sin_high;

  assign cos_low  = tq_jm_trig_rom0(cos_index2_reg[PART_W-1:0]);
  assign cos_high = tq_jm_trig_rom1(cos_index2_reg[PART_W-1:0]);
  assign sin_low  = tq_jm_trig_rom0(sin_index2_reg[PART_W-1:0]);
  assign sin_high = tq_jm_trig_rom1(sin_index2_reg[PART_W-1:0]);

  always @(posedge clk) begin
    pt3_reg      <= pt2_reg;
    cos3_reg     <= cos_index2_reg[PART_W] ? cos_high : cos_low;
    sin3_reg     <= sin_index2_reg[PART_W] ? sin_high : sin_low;
    cos_neg3_reg <= cos_neg2_reg;
    sin_neg3_reg <= sin_neg2_reg;
  end

  // ===========================================================================
  // D4: products
  // ===========================================================================
  reg [  PT_W-1:0] pt4_reg;
  reg [PROD_W-1:0] prod_x4_reg;
  reg [PROD_W-1:0] prod_y4_reg;
  reg              cos_neg4_reg;
  reg              sin_neg4_reg;

  always @(posedge clk) begin
    pt4_reg      <= pt3_reg;
    prod_x4_reg  <= pt3_reg * cos3_reg;
    prod_y4_reg  <= pt3_reg * sin3_reg;
    cos_neg4_reg <= cos_neg3_reg;
    sin_neg4_reg <= sin_neg3_reg;
  end

  // ===========================================================================
  // D5: quadrant signs
  // ===========================================================================
  reg  [  PT_W-1:0] pt5_reg;
  reg  [TERM_W-1:0] term_x5_reg;
  reg  [TERM_W-1:0] term_y5_reg;

  wire [TERM_W-1:0] magnitude_x;
  wire [TERM_W-1:0] magnitude_y;

  assign magnitude_x = {{(TERM_W - PROD_W) {1'b0}}, prod_x4_reg};
  assign magnitude_y = {{(TERM_W - PROD_W) {1'b0}}, prod_y4_reg};

  always @(posedge clk) begin
    pt5_reg     <= pt4_reg;
    term_x5_reg <= cos_neg4_reg ? -magnitude_x : magnitude_x;
    term_y5_reg <= sin_neg4_reg ? -magnitude_y : magnitude_y;
  end

  assign pt_out = pt5_reg;
  assign term_x = term_x5_reg;
  assign term_y = term_y5_reg;

endmodule
