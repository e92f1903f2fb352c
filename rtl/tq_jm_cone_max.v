// =============================================================================
// tq_jm_cone_max.v : four-stage pipelined maximum tree
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_cone_max #(
    parameter N     = `TQJ_NCAND,
    parameter KEY_W = 1 + `TQJ_PT_W + `TQJ_IDX_W
) (
    input  wire               clk,
    input  wire [N*KEY_W-1:0] keys,
    output wire [  KEY_W-1:0] best
);

  // ===========================================================================
  // Tree shape
  // ===========================================================================
  // Eight levels with a register after every second one, so the depth is four
  // cycles for any N up to 256.  Levels past the root pass their node on.
  localparam LEVELS = 8;

  function integer level_count;
    input integer level;
    integer k;
    begin
      level_count = N;
      for (k = 0; k < level; k = k + 1) level_count = (level_count + 1) / 2;
    end
  endfunction

  // ===========================================================================
  // Levels
  // ===========================================================================
  // Keys are distinct, so the compare needs no tie rule.
  genvar l;
  genvar j;
  generate
    for (l = 1; l <= LEVELS; l = l + 1) begin : g_level
      localparam COUNT = level_count(l);
      localparam PREV_COUNT = level_count(l - 1);
      wire [PREV_COUNT*KEY_W-1:0] below;
      wire [     COUNT*KEY_W-1:0] level;

      if (l == 1) begin : g_first
        assign below = keys;
      end else begin : g_next
        assign below = g_level[l-1].level;
      end

      for (j = 0; j < COUNT; j = j + 1) begin : g_node
        wire [KEY_W-1:0] left;
        wire [KEY_W-1:0] win;

        assign left = below[2*j*KEY_W+:KEY_W];

        if (2 * j + 1 < PREV_COUNT) begin : g_compare
          wire [KEY_W-1:0] right;
          assign right = below[(2*j+1)*KEY_W+:KEY_W];
          assign win   = (right > left) ? right : left;
        end else begin : g_pass
          assign win = left;
        end

        if (l % 2 == 0) begin : g_reg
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

  assign best = g_level[LEVELS].level;

endmodule
