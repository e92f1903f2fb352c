// =============================================================================
// tq_lane_sort.v : pT sort of one cycle's objects into lanes
// =============================================================================
`include "tq_defs.vh"

module tq_lane_sort #(
    parameter LANES = 3,
    parameter WIDTH = 45
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [LANES*WIDTH-1:0] item,
    input  wire [      LANES-1:0] item_valid,
    output wire [LANES*WIDTH-1:0] lane,
    output wire [      LANES-1:0] lane_valid
);

  // pT sits in the low bits of every record
  localparam PT_W = `TQ_PT_W;
  localparam RANK_W = 2;

  // ===========================================================================
  // Ranks
  // ===========================================================================
  // The rank of an item is the number of valid items that beat it.  The lower
  // link wins a tie, so ranks of valid items are unique and dense.
  reg     [LANES*RANK_W-1:0] rank;
  reg     [      RANK_W-1:0] count;
  reg                        ahead;
  integer                    a;
  integer                    b;

  always @* begin
    rank = {LANES * RANK_W{1'b0}};
    for (a = 0; a < LANES; a = a + 1) begin
      count = {RANK_W{1'b0}};
      for (b = 0; b < LANES; b = b + 1) begin
        if (b < a) ahead = item[b*WIDTH+:PT_W] >= item[a*WIDTH+:PT_W];
        else ahead = item[b*WIDTH+:PT_W] > item[a*WIDTH+:PT_W];
        if (b != a && item_valid[b] && ahead) count = count + 1'b1;
      end
      rank[a*RANK_W+:RANK_W] = count;
    end
  end

  // ===========================================================================
  // Lane select
  // ===========================================================================
  reg     [LANES*WIDTH-1:0] lane_next;
  reg     [      LANES-1:0] lane_valid_next;
  reg     [LANES*WIDTH-1:0] lane_reg;
  reg     [      LANES-1:0] lane_valid_reg;
  integer                   k;
  integer                   src;

  always @* begin
    lane_next       = {LANES * WIDTH{1'b0}};
    lane_valid_next = {LANES{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      for (src = 0; src < LANES; src = src + 1) begin
        if (item_valid[src] && rank[src*RANK_W+:RANK_W] == k[RANK_W-1:0]) begin
          lane_next[k*WIDTH+:WIDTH] = lane_next[k*WIDTH+:WIDTH] | item[src*WIDTH+:WIDTH];
          lane_valid_next[k]        = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_valid_reg <= {LANES{1'b0}};
    end else begin
      lane_valid_reg <= lane_valid_next;
    end
  end

  always @(posedge clk) begin
    lane_reg <= lane_next;
  end

  assign lane       = lane_reg;
  assign lane_valid = lane_valid_reg;

endmodule
