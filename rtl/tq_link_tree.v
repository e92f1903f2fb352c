// =============================================================================
// tq_link_tree.v : pipelined 22-input adder tree
// =============================================================================
`include "tq_defs.vh"

module tq_link_tree #(
    parameter N     = `TQ_NTRK,
    parameter IN_W  = `TQ_PT_W,
    parameter OUT_W = 20
) (
    input  wire              clk,
    input  wire [N*IN_W-1:0] terms,
    output reg  [ OUT_W-1:0] sum_reg
);

  localparam N1 = (N + 1) / 2;
  localparam N2 = (N1 + 1) / 2;
  localparam N3 = (N2 + 1) / 2;
  localparam N4 = (N3 + 1) / 2;

  wire [N1*OUT_W-1:0] level1;
  reg  [N1*OUT_W-1:0] level1_reg;
  wire [N2*OUT_W-1:0] level2;
  wire [N3*OUT_W-1:0] level3;
  reg  [N3*OUT_W-1:0] level3_reg;
  wire [N4*OUT_W-1:0] level4;
  wire [   OUT_W-1:0] total;

  genvar i;
  generate
    // -------------------------------------------------------------------------
    // Stage 1
    // -------------------------------------------------------------------------
    for (i = 0; i < N1; i = i + 1) begin : g_l1
      wire [OUT_W-1:0] lo = {{(OUT_W - IN_W) {1'b0}}, terms[2*i*IN_W+:IN_W]};
      if (2 * i + 1 < N) begin : g_add
        wire [OUT_W-1:0] hi = {{(OUT_W - IN_W) {1'b0}}, terms[(2*i+1)*IN_W+:IN_W]};
        assign level1[i*OUT_W+:OUT_W] = lo + hi;
      end else begin : g_pass
        assign level1[i*OUT_W+:OUT_W] = lo;
      end
    end

    // -------------------------------------------------------------------------
    // Stage 2
    // -------------------------------------------------------------------------
    for (i = 0; i < N2; i = i + 1) begin : g_l2
      if (2 * i + 1 < N1) begin : g_add
        assign level2[i*OUT_W+:OUT_W] = level1_reg[2*i*OUT_W+:OUT_W] + level1_reg[(2*i+1)*OUT_W+:OUT_W];
      end else begin : g_pass
        assign level2[i*OUT_W+:OUT_W] = level1_reg[2*i*OUT_W+:OUT_W];
      end
    end

    for (i = 0; i < N3; i = i + 1) begin : g_l3
      if (2 * i + 1 < N2) begin : g_add
        assign level3[i*OUT_W+:OUT_W] = level2[2*i*OUT_W+:OUT_W] + level2[(2*i+1)*OUT_W+:OUT_W];
      end else begin : g_pass
        assign level3[i*OUT_W+:OUT_W] = level2[2*i*OUT_W+:OUT_W];
      end
    end

    // -------------------------------------------------------------------------
    // Stage 3
    // -------------------------------------------------------------------------
    for (i = 0; i < N4; i = i + 1) begin : g_l4
      if (2 * i + 1 < N3) begin : g_add
        assign level4[i*OUT_W+:OUT_W] = level3_reg[2*i*OUT_W+:OUT_W] + level3_reg[(2*i+1)*OUT_W+:OUT_W];
      end else begin : g_pass
        assign level4[i*OUT_W+:OUT_W] = level3_reg[2*i*OUT_W+:OUT_W];
      end
    end

    // -------------------------------------------------------------------------
    // Stage 4, a single pass-through when the inputs fit in eight
    // -------------------------------------------------------------------------
    if (N4 > 1) begin : g_total_add
      assign total = level4[0+:OUT_W] + level4[OUT_W+:OUT_W];
    end else begin : g_total_pass
      assign total = level4[0+:OUT_W];
    end
  endgenerate

  always @(posedge clk) begin
    level1_reg <= level1;
    level3_reg <= level3;
    sum_reg    <= total;
  end

endmodule
