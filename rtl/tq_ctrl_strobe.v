// =============================================================================
// tq_ctrl_strobe.v : one scheduled strobe with region and tag
// =============================================================================
`include "tq_defs.vh"

module tq_ctrl_strobe #(
    parameter TIME       = `TQ_T_RB_RD,
    parameter T_HDR      = `TQ_T_ING_HDR,
    parameter FRAME      = `TQ_FRAME,
    parameter REGIONS    = `TQ_NREG,
    parameter REGION_CYC = `TQ_REGION_CYC,
    parameter HIST       = 4,
    parameter PHASE_W    = 6,
    parameter REGION_W   = `TQ_REGION_W,
    parameter TAG_W      = `TQ_TAG_W,
    parameter RESET_MASK = 1
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [   PHASE_W-1:0] phase_next,
    // a strobe reads only the history entries of its own slots
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [HIST*TAG_W-1:0] hist_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [      HIST-1:0] hist_valid_next,
    output wire                  strobe,
    output wire [  REGION_W-1:0] region,
    output wire [     TAG_W-1:0] tag
);

  // ===========================================================================
  // Slot decode
  // ===========================================================================
  // Region r of an event falls X cycles after the event's ing_hdr cycle, which
  // is phase 0 of that event, so K events have started since.  The history
  // shifts at the end of a phase-0 cycle, so a slot on phase 0 finds its event
  // one entry nearer the front.
  wire [REGIONS-1:0] hit;
  wire [REGIONS*TAG_W-1:0] hit_tag;

  genvar r;
  generate
    for (r = 0; r < REGIONS; r = r + 1) begin : g_region
      localparam integer X = TIME - T_HDR + REGION_CYC * r;
      localparam integer K = X / FRAME;
      localparam integer Q = X % FRAME;
      localparam integer SLOT = (Q == 0) ? K - 1 : K;

      assign hit[r] = hist_valid_next[SLOT] & (phase_next == Q[PHASE_W-1:0]);
      assign hit_tag[r*TAG_W+:TAG_W] = hist_next[SLOT*TAG_W+:TAG_W];
    end
  endgenerate

  reg     [REGION_W-1:0] region_next;
  reg     [   TAG_W-1:0] tag_next;
  integer                i;

  always @* begin
    region_next = {REGION_W{1'b0}};
    tag_next    = {TAG_W{1'b0}};
    for (i = 0; i < REGIONS; i = i + 1) begin
      region_next = region_next | ({REGION_W{hit[i]}} & i[REGION_W-1:0]);
      tag_next    = tag_next | ({TAG_W{hit[i]}} & hit_tag[i*TAG_W+:TAG_W]);
    end
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================
  reg                strobe_reg;
  reg [REGION_W-1:0] region_reg;
  reg [   TAG_W-1:0] tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      strobe_reg <= 1'b0;
    end else begin
      strobe_reg <= |hit;
    end
  end

  always @(posedge clk) begin
    region_reg <= region_next;
    tag_reg    <= tag_next;
  end

  // RESET_MASK keeps the strobe low on the first reset cycle, because no unit
  // may start on the edge that clears it. With RESET_MASK cleared the register
  // is passed as it stands, which is the timing of tq_jetmet's schedule.
  generate
    if (RESET_MASK) begin : g_mask
      assign strobe = strobe_reg & rst_n;
    end else begin : g_pass
      assign strobe = strobe_reg;
    end
  endgenerate

  assign region = region_reg;
  assign tag    = tag_reg;

endmodule
