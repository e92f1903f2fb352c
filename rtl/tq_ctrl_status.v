// =============================================================================
// tq_ctrl_status.v : status counters and sticky error bits
// =============================================================================
`include "tq_defs.vh"

module tq_ctrl_status #(
    parameter STAT_N = 26,
    parameter CNT_W  = 32
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    clear_all,
    input  wire [      STAT_N-1:0] count_clear,
    input  wire [      STAT_N-1:0] sticky_clear,
    input  wire                    ing_evt_valid,
    input  wire [  `TQ_DROP_W-1:0] ing_evt_drop_trk,
    input  wire [  `TQ_DROP_W-1:0] ing_evt_drop_had,
    input  wire [  `TQ_DROP_W-1:0] ing_evt_drop_em,
    input  wire [  `TQ_DROP_W-1:0] ing_evt_drop_mu,
    input  wire [   `TQ_NPORT-1:0] ing_stat_align_err,
    input  wire [   `TQ_NPORT-1:0] ing_stat_proto_err,
    input  wire [   `TQ_OOS_W-1:0] ing_stat_oos,
    input  wire                    vtx_frz_valid,
    input  wire                    vtx_frz_missing,
    input  wire                    vtx_stat_late,
    input  wire                    vtx_stat_unmatched,
    input  wire                    vtx_stat_dup,
    input  wire                    out_stat_valid,
    input  wire [ `TQ_TRUNC_W-1:0] out_stat_trunc,
    output wire [STAT_N*CNT_W-1:0] counts,
    output wire [      STAT_N-1:0] sticky
);

  // ===========================================================================
  // Counter index
  // ===========================================================================
  localparam DROP_W = `TQ_DROP_W;
  localparam TRUNC_W = `TQ_TRUNC_W;
  localparam OOS_W = `TQ_OOS_W;

  localparam STAT_DROP_TRK = 0;
  localparam STAT_DROP_HAD = 1;
  localparam STAT_DROP_EM = 2;
  localparam STAT_DROP_MU = 3;
  localparam STAT_OUT_TRUNC = 4;
  localparam STAT_VTX_MISS = 5;
  localparam STAT_VTX_LATE = 6;
  localparam STAT_VTX_UNMATCHED = 7;
  localparam STAT_VTX_DUP = 8;
  localparam STAT_OOS = 9;
  localparam STAT_ALIGN = 10;
  localparam STAT_PROTO = STAT_ALIGN + `TQ_NPORT;

  // ===========================================================================
  // Increments
  // ===========================================================================
  wire [DROP_W-1:0] drop_trk = ing_evt_valid ? ing_evt_drop_trk : {DROP_W{1'b0}};
  wire [DROP_W-1:0] drop_had = ing_evt_valid ? ing_evt_drop_had : {DROP_W{1'b0}};
  wire [DROP_W-1:0] drop_em = ing_evt_valid ? ing_evt_drop_em : {DROP_W{1'b0}};
  wire [DROP_W-1:0] drop_mu = ing_evt_valid ? ing_evt_drop_mu : {DROP_W{1'b0}};
  wire [TRUNC_W-1:0] trunc = out_stat_valid ? out_stat_trunc : {TRUNC_W{1'b0}};
  wire vtx_miss = vtx_frz_valid & vtx_frz_missing;

  wire [STAT_N-1:0] clear = count_clear | {STAT_N{clear_all}};
  wire [STAT_N-1:0] hit;

  assign hit[STAT_DROP_TRK] = |drop_trk;
  assign hit[STAT_DROP_HAD] = |drop_had;
  assign hit[STAT_DROP_EM] = |drop_em;
  assign hit[STAT_DROP_MU] = |drop_mu;
  assign hit[STAT_OUT_TRUNC] = |trunc;
  assign hit[STAT_VTX_MISS] = vtx_miss;
  assign hit[STAT_VTX_LATE] = vtx_stat_late;
  assign hit[STAT_VTX_UNMATCHED] = vtx_stat_unmatched;
  assign hit[STAT_VTX_DUP] = vtx_stat_dup;
  assign hit[STAT_OOS] = |ing_stat_oos;
  assign hit[STAT_ALIGN+:`TQ_NPORT] = ing_stat_align_err;
  assign hit[STAT_PROTO+:`TQ_NPORT] = ing_stat_proto_err;

  // ===========================================================================
  // Counters
  // ===========================================================================
  tq_ctrl_count #(
      .INC_W(DROP_W),
      .CNT_W(CNT_W)
  ) u_drop_trk (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear[STAT_DROP_TRK]),
      .inc  (drop_trk),
      .value(counts[STAT_DROP_TRK*CNT_W+:CNT_W])
  );

  tq_ctrl_count #(
      .INC_W(DROP_W),
      .CNT_W(CNT_W)
  ) u_drop_had (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear[STAT_DROP_HAD]),
      .inc  (drop_had),
      .value(counts[STAT_DROP_HAD*CNT_W+:CNT_W])
  );

  tq_ctrl_count #(
      .INC_W(DROP_W),
      .CNT_W(CNT_W)
  ) u_drop_em (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear[STAT_DROP_EM]),
      .inc  (drop_em),
      .value(counts[STAT_DROP_EM*CNT_W+:CNT_W])
  );

  tq_ctrl_count #(
      .INC_W(DROP_W),
      .CNT_W(CNT_W)
  ) u_drop_mu (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear[STAT_DROP_MU]),
      .inc  (drop_mu),
      .value(counts[STAT_DROP_MU*CNT_W+:CNT_W])
  );

  tq_ctrl_count #(
      .INC_W(TRUNC_W),
      .CNT_W(CNT_W)
  ) u_out_trunc (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear[STAT_OUT_TRUNC]),
      .inc  (trunc),
      .value(counts[STAT_OUT_TRUNC*CNT_W+:CNT_W])
  );

  tq_ctrl_count #(
      .INC_W(1),
      .CNT_W(CNT_W)
  ) u_vtx_miss (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear[STAT_VTX_MISS]),
      .inc  (vtx_miss),
      .value(counts[STAT_VTX_MISS*CNT_W+:CNT_W])
  );

  tq_ctrl_count #(
      .INC_W(1),
      .CNT_W(CNT_W)
  ) u_vtx_late (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear[STAT_VTX_LATE]),
      .inc  (vtx_stat_late),
      .value(counts[STAT_VTX_LATE*CNT_W+:CNT_W])
  );

  tq_ctrl_count #(
      .INC_W(1),
      .CNT_W(CNT_W)
  ) u_vtx_unmatched (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear[STAT_VTX_UNMATCHED]),
      .inc  (vtx_stat_unmatched),
      .value(counts[STAT_VTX_UNMATCHED*CNT_W+:CNT_W])
  );

  tq_ctrl_count #(
      .INC_W(1),
      .CNT_W(CNT_W)
  ) u_vtx_dup (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear[STAT_VTX_DUP]),
      .inc  (vtx_stat_dup),
      .value(counts[STAT_VTX_DUP*CNT_W+:CNT_W])
  );

  tq_ctrl_count #(
      .INC_W(OOS_W),
      .CNT_W(CNT_W)
  ) u_oos (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear[STAT_OOS]),
      .inc  (ing_stat_oos),
      .value(counts[STAT_OOS*CNT_W+:CNT_W])
  );

  genvar p;
  generate
    for (p = 0; p < `TQ_NPORT; p = p + 1) begin : g_port
      tq_ctrl_count #(
          .INC_W(1),
          .CNT_W(CNT_W)
      ) u_align (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(clear[STAT_ALIGN+p]),
          .inc  (ing_stat_align_err[p]),
          .value(counts[(STAT_ALIGN+p)*CNT_W+:CNT_W])
      );

      tq_ctrl_count #(
          .INC_W(1),
          .CNT_W(CNT_W)
      ) u_proto (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(clear[STAT_PROTO+p]),
          .inc  (ing_stat_proto_err[p]),
          .value(counts[(STAT_PROTO+p)*CNT_W+:CNT_W])
      );
    end
  endgenerate

  // ===========================================================================
  // Sticky bits
  // ===========================================================================
  // A set meeting its clear wins, so an error on the clear cycle is kept.
  reg [STAT_N-1:0] sticky_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sticky_reg <= {STAT_N{1'b0}};
    end else begin
      sticky_reg <= (sticky_reg & ~(sticky_clear |{STAT_N{clear_all}})) | hit;
    end
  end

  assign sticky = sticky_reg;

endmodule
