// =============================================================================
// tq_jm_cone_sum.v : jet pT and constituent count adder tree
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_cone_sum #(
    parameter N     = `TQJ_NCAND,
    parameter IN_W  = `TQJ_PT_W,
    parameter SUM_W = `TQJ_PT_W + `TQJ_IDX_W,
    parameter CNT_W = `TQJ_NCONST_W
) (
    input  wire              clk,
    input  wire [     N-1:0] members,
    input  wire [N*IN_W-1:0] terms,
    output wire [ SUM_W-1:0] sum,
    output wire [ CNT_W-1:0] count
);

  // ===========================================================================
  // Tree shape
  // ===========================================================================
  // Same shape as tq_jm_cone_max: eight levels, a register after every second
  // one, four cycles for any N up to 256.  A node is {count, sum}.
  localparam LEVELS = 8;
  localparam NODE_W = CNT_W + SUM_W;

  function integer level_count;
    input integer level;
    integer k;
    begin
      level_count = N;
      for (k = 0; k < level; k = k + 1) level_count = (level_count + 1) / 2;
    end
  endfunction

  // ===========================================================================
  // Leaves
  // ===========================================================================
  wire [N*NODE_W-1:0] leaves;

  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_leaf
      wire [IN_W-1:0] term;
      assign term = members[i] ? terms[i*IN_W+:IN_W] : {IN_W{1'b0}};
      assign leaves[i*NODE_W+:NODE_W] = {
        {(CNT_W - 1) {1'b0}}, members[i], {(SUM_W - IN_W) {1'b0}}, term
      };
    end
  endgenerate

  // ===========================================================================
  // Levels
  // ===========================================================================
  genvar l;
  genvar j;
  generate
    for (l = 1; l <= LEVELS; l = l + 1) begin : g_level
      localparam COUNT = level_count(l);
      localparam PREV_COUNT = level_count(l - 1);
      wire [PREV_COUNT*NODE_W-1:0] below;
      wire [     COUNT*NODE_W-1:0] level;

      if (l == 1) begin : g_first
        assign below = leaves;
      end else begin : g_next
        assign below = g_level[l-1].level;
      end

      for (j = 0; j < COUNT; j = j + 1) begin : g_node
        wire [NODE_W-1:0] left;
        wire [NODE_W-1:0] total;

        assign left = below[2*j*NODE_W+:NODE_W];

        if (2 * j + 1 < PREV_COUNT) begin : g_add
          wire [NODE_W-1:0] right;
          assign right = below[(2*j+1)*NODE_W+:NODE_W];
          assign total[SUM_W-1:0] = left[SUM_W-1:0] + right[SUM_W-1:0];
          assign total[NODE_W-1:SUM_W] = left[NODE_W-1:SUM_W] + right[NODE_W-1:SUM_W];
        end else begin : g_pass
          assign total = left;
        end

        if (l % 2 == 0) begin : g_reg
          reg [NODE_W-1:0] total_reg;
          always @(posedge clk) begin
            total_reg <= total;
          end
          assign level[j*NODE_W+:NODE_W] = total_reg;
        end else begin : g_wire
          assign level[j*NODE_W+:NODE_W] = total;
        end
      end
    end
  endgenerate

  assign sum   = g_level[LEVELS].level[SUM_W-1:0];
  assign count = g_level[LEVELS].level[NODE_W-1:SUM_W];

endmodule
