// =============================================================================
// tq_pv_peak_sum.v : pair sums and window sums
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pv_peak_sum (
    input  wire                             clk,
    input  wire [`TQV_NBIN*`TQV_HIST_W-1:0] search,
    input  wire [                      1:0] span,
    output wire [`TQV_NBIN*`TQV_WSUM_W-1:0] sums
);

  localparam NBIN = `TQV_NBIN;
  localparam HIST_W = `TQV_HIST_W;
  localparam PAIR_W = `TQV_PAIR_W;
  localparam WSUM_W = `TQV_WSUM_W;

  // ===========================================================================
  // Pair sums
  // ===========================================================================
  reg [NBIN*PAIR_W-1:0] pair_reg;

  genvar b;
  generate
    for (b = 0; b < NBIN; b = b + 1) begin : g_pair
      wire [PAIR_W-1:0] bin_low;
      wire [PAIR_W-1:0] bin_high;

      assign bin_low = {1'b0, search[b*HIST_W+:HIST_W]};

      if (b + 1 < NBIN) begin : g_inside
        assign bin_high = {1'b0, search[(b+1)*HIST_W+:HIST_W]};
      end else begin : g_edge
        assign bin_high = {PAIR_W{1'b0}};
      end

      always @(posedge clk) begin
        pair_reg[b*PAIR_W+:PAIR_W] <= bin_low + bin_high;
      end
    end
  endgenerate

  // ===========================================================================
  // Window sums
  // ===========================================================================
  // The search copy still holds the event one cycle after the pair sums, so
  // single bins are read from it again rather than registered.
  reg [NBIN*WSUM_W-1:0] sum_reg;

  generate
    for (b = 0; b < NBIN; b = b + 1) begin : g_window
      wire [WSUM_W-1:0] bin;
      wire [WSUM_W-1:0] pair;
      wire [WSUM_W-1:0] next_bin;
      wire [WSUM_W-1:0] next_pair;
      wire [WSUM_W-1:0] tail;
      reg  [WSUM_W-1:0] window;

      assign bin  = {{(WSUM_W - HIST_W) {1'b0}}, search[b*HIST_W+:HIST_W]};
      assign pair = {{(WSUM_W - PAIR_W) {1'b0}}, pair_reg[b*PAIR_W+:PAIR_W]};

      if (b + 2 < NBIN) begin : g_inside
        assign next_bin  = {{(WSUM_W - HIST_W) {1'b0}}, search[(b+2)*HIST_W+:HIST_W]};
        assign next_pair = {{(WSUM_W - PAIR_W) {1'b0}}, pair_reg[(b+2)*PAIR_W+:PAIR_W]};
      end else begin : g_edge
        assign next_bin  = {WSUM_W{1'b0}};
        assign next_pair = {WSUM_W{1'b0}};
      end

      assign tail = span[0] ? next_pair : next_bin;

      always @(*) begin
        case (span)
          2'd0:    window = bin;
          2'd1:    window = pair;
          default: window = pair + tail;
        endcase
      end

      always @(posedge clk) begin
        sum_reg[b*WSUM_W+:WSUM_W] <= window;
      end
    end
  endgenerate

  assign sums = sum_reg;

endmodule
