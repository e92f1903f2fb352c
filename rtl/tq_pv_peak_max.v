// =============================================================================
// tq_pv_peak_max.v : pipelined maximum tree over the window sums
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pv_peak_max (
    input  wire                             clk,
    input  wire [`TQV_NBIN*`TQV_WSUM_W-1:0] sums,
    output wire [          `TQV_WSUM_W-1:0] best_sum,
    output wire [           `TQV_BIN_W-1:0] best_bin
);

  localparam NBIN = `TQV_NBIN;
  localparam WSUM_W = `TQV_WSUM_W;
  localparam LEVELS = `TQV_BIN_W;

  // ===========================================================================
  // Levels
  // ===========================================================================
  // A node of level l is {offset, sum}, the offset being the l-bit position of
  // the winning bin inside the node's span. A register follows every second
  // level and the last one.
  genvar l;
  genvar j;
  generate
    for (l = 1; l <= LEVELS; l = l + 1) begin : g_level
      localparam COUNT = NBIN >> l;
      localparam KEY_W = WSUM_W + l;
      wire [2*COUNT*(KEY_W-1)-1:0] below;
      wire [      COUNT*KEY_W-1:0] level;

      if (l == 1) begin : g_first
        assign below = sums;
      end else begin : g_next
        assign below = g_level[l-1].level;
      end

      for (j = 0; j < COUNT; j = j + 1) begin : g_node
        wire [KEY_W-2:0] left;
        wire [KEY_W-2:0] right;
        wire             right_wins;
        wire [KEY_W-1:0] win;

        assign left = below[2*j*(KEY_W-1)+:(KEY_W-1)];
        assign right = below[(2*j+1)*(KEY_W-1)+:(KEY_W-1)];

        // ties go to the lower bin
        assign right_wins = right[WSUM_W-1:0] > left[WSUM_W-1:0];
        assign win = right_wins ? {1'b1, right} : {1'b0, left};

        if (l % 2 == 0 || l == LEVELS) begin : g_reg
          reg [KEY_W-1:0] win_reg;
          always @(posedge clk) begin
            win_reg <= win;
          end
          assign level[j*KEY_W+:KEY_W] = win_reg;
        end else begin : g_wire
          assign level[j*KEY_W+:KEY_W] = win;
        end
      end
    end
  endgenerate

  assign best_sum = g_level[LEVELS].level[WSUM_W-1:0];
  assign best_bin = g_level[LEVELS].level[WSUM_W+LEVELS-1:WSUM_W];

endmodule
