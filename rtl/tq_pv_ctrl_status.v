// =============================================================================
// tq_pv_ctrl_status.v : status counters and sticky bits
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pv_ctrl_status #(
    parameter CNT_W = 32
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         clear_all,
    input  wire [      `TQV_NCOUNT-1:0] count_clear,
    input  wire [      `TQV_NCOUNT-1:0] sticky_clear,
    input  wire [       `TQV_NLINK-1:0] align_err,
    input  wire [       `TQV_NLINK-1:0] proto_err,
    input  wire                         no_vtx,
    input  wire                         vtx_sent,
    input  wire [   `TQV_SEL_CNT_W-1:0] sel_count,
    output wire [`TQV_NCOUNT*CNT_W-1:0] counts,
    output wire [      `TQV_NCOUNT-1:0] sticky
);

  // ===========================================================================
  // Increments
  // ===========================================================================
  wire [`TQV_NCOUNT-1:0] hit;
  wire [`TQV_NCOUNT-1:0] clear = count_clear | {`TQV_NCOUNT{clear_all}};

  assign hit[`TQV_CNT_ALIGN0+:`TQV_NLINK] = align_err;
  assign hit[`TQV_CNT_PROTO0+:`TQV_NLINK] = proto_err;
  assign hit[`TQV_CNT_NO_VTX]             = no_vtx;
  assign hit[`TQV_CNT_VTX_SENT]           = vtx_sent;
  assign hit[`TQV_CNT_TRK_SEL]            = |sel_count;

  // ===========================================================================
  // Counters
  // ===========================================================================
  genvar i;
  generate
    for (i = 0; i < `TQV_CNT_TRK_SEL; i = i + 1) begin : g_count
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

  tq_ctrl_count #(
      .INC_W(`TQV_SEL_CNT_W),
      .CNT_W(CNT_W)
  ) u_trk_sel (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear[`TQV_CNT_TRK_SEL]),
      .inc  (sel_count),
      .value(counts[`TQV_CNT_TRK_SEL*CNT_W+:CNT_W])
  );

  // ===========================================================================
  // Sticky bits
  // ===========================================================================
  // A set on the cycle of its clear wins, so that event is still reported.
  reg [`TQV_NCOUNT-1:0] sticky_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sticky_reg <= {`TQV_NCOUNT{1'b0}};
    end else begin
      sticky_reg <= (sticky_reg & ~(sticky_clear |{`TQV_NCOUNT{clear_all}})) | hit;
    end
  end

  assign sticky = sticky_reg;

endmodule
