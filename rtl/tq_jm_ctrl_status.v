// =============================================================================
// tq_jm_ctrl_status.v : status counters and sticky bits
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_ctrl_status #(
    parameter CNT_W = 32
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         clear_all,
    input  wire [      `TQJ_NCOUNT-1:0] count_clear,
    input  wire [      `TQJ_NCOUNT-1:0] sticky_clear,
    input  wire [     `TQJ_NSTREAM-1:0] align_err,
    input  wire [     `TQJ_NSTREAM-1:0] proto_err,
    input  wire                         jet_trunc,
    input  wire                         jet_sat,
    input  wire                         met_sat,
    output wire [`TQJ_NCOUNT*CNT_W-1:0] counts,
    output wire [      `TQJ_NCOUNT-1:0] sticky
);

  // ===========================================================================
  // Increments
  // ===========================================================================
  wire [`TQJ_NCOUNT-1:0] hit;
  wire [`TQJ_NCOUNT-1:0] clear = count_clear | {`TQJ_NCOUNT{clear_all}};

  assign hit[`TQJ_CNT_ALIGN0+:`TQJ_NSTREAM] = align_err;
  assign hit[`TQJ_CNT_PROTO0+:`TQJ_NSTREAM] = proto_err;
  assign hit[`TQJ_CNT_JET_TRUNC]            = jet_trunc;
  assign hit[`TQJ_CNT_JET_SAT]              = jet_sat;
  assign hit[`TQJ_CNT_MET_SAT]              = met_sat;

  // ===========================================================================
  // Counters
  // ===========================================================================
  genvar i;
  generate
    for (i = 0; i < `TQJ_NCOUNT; i = i + 1) begin : g_count
      tq_ctrl_count #(
          .INC_W(1),
          .CNT_W(CNT_W)
      ) u_count (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(clear[i]),
          .inc  (hit[i]),
          .value(counts[i*CNT_W+:CNT_W])
      );
    end
  endgenerate

  // ===========================================================================
  // Sticky bits
  // ===========================================================================
  // A set on the cycle of its clear wins, so that error is still reported.
  reg [`TQJ_NCOUNT-1:0] sticky_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sticky_reg <= {`TQJ_NCOUNT{1'b0}};
    end else begin
      sticky_reg <= (sticky_reg & ~(sticky_clear |{`TQJ_NCOUNT{clear_all}})) | hit;
    end
  end

  assign sticky = sticky_reg;

endmodule
