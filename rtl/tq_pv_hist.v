// =============================================================================
// tq_pv_hist.v : fill histogram and search copy
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pv_hist (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [`TQV_NLINK*`TQV_LANE_W-1:0] lanes,
    input  wire                              copy,
    output wire [ `TQV_NBIN*`TQV_HIST_W-1:0] search
);

  localparam NBIN = `TQV_NBIN;
  localparam HIST_W = `TQV_HIST_W;
  localparam WT_W = `TQV_WT_W;
  localparam BIN_W = `TQV_BIN_W;
  localparam LANE_W = `TQV_LANE_W;

  // ===========================================================================
  // Lane fields
  // ===========================================================================
  wire [LANE_W-1:0] lane0;
  wire [LANE_W-1:0] lane1;
  wire [LANE_W-1:0] lane2;
  wire              valid0;
  wire              valid1;
  wire              valid2;
  wire [ BIN_W-1:0] bin0;
  wire [ BIN_W-1:0] bin1;
  wire [ BIN_W-1:0] bin2;
  wire [  WT_W-1:0] weight0;
  wire [  WT_W-1:0] weight1;
  wire [  WT_W-1:0] weight2;

  assign lane0   = lanes[0*LANE_W+:LANE_W];
  assign lane1   = lanes[1*LANE_W+:LANE_W];
  assign lane2   = lanes[2*LANE_W+:LANE_W];
  assign valid0  = lane0[`TQV_LANE_VALID];
  assign valid1  = lane1[`TQV_LANE_VALID];
  assign valid2  = lane2[`TQV_LANE_VALID];
  assign bin0    = lane0[`TQV_LANE_BIN];
  assign bin1    = lane1[`TQV_LANE_BIN];
  assign bin2    = lane2[`TQV_LANE_BIN];
  assign weight0 = lane0[`TQV_LANE_WT];
  assign weight1 = lane1[`TQV_LANE_WT];
  assign weight2 = lane2[`TQV_LANE_WT];

  // ===========================================================================
  // Bins
  // ===========================================================================
  // The ingress merge leaves at most one valid lane per bin, so the matching
  // weights are ORed rather than added.
  genvar b;
  generate
    for (b = 0; b < NBIN; b = b + 1) begin : g_bin
      localparam [BIN_W-1:0] INDEX = b;

      wire              hit0;
      wire              hit1;
      wire              hit2;
      wire [  WT_W-1:0] increment;
      reg  [HIST_W-1:0] fill_reg;
      reg  [HIST_W-1:0] search_reg;

      assign hit0 = valid0 & (bin0 == INDEX);
      assign hit1 = valid1 & (bin1 == INDEX);
      assign hit2 = valid2 & (bin2 == INDEX);
      assign increment = ({WT_W{hit0}} & weight0) | ({WT_W{hit1}} & weight1) |
          ({WT_W{hit2}} & weight2);

      // fill restarts from the copy cycle's increment
      always @(posedge clk) begin
        if (!rst_n) begin
          fill_reg   <= {HIST_W{1'b0}};
          search_reg <= {HIST_W{1'b0}};
        end else if (copy) begin
          fill_reg   <= {{(HIST_W - WT_W) {1'b0}}, increment};
          search_reg <= fill_reg;
        end else begin
          fill_reg <= fill_reg + {{(HIST_W - WT_W) {1'b0}}, increment};
        end
      end

      assign search[b*HIST_W+:HIST_W] = search_reg;
    end
  endgenerate

endmodule
