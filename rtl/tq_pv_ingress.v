// =============================================================================
// tq_pv_ingress.v : track links, selection and same-bin merge
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pv_ingress (
    input wire clk,
    input wire rst_n,

    // track links, link 0 in the low bits
    input wire [`TQV_NLINK-1:0] s_trk_tvalid,
    input wire [`TQV_NLINK*64-1:0] s_trk_tdata,
    input wire [`TQV_NLINK-1:0] s_trk_tlast,
    input wire [`TQV_NLINK-1:0] s_trk_tuser,

    // frame position of the beat in the input register
    input wire                 frame_on,
    input wire [          5:0] frame_cycle,
    input wire                 frame_epoch,
    input wire [`TQV_BX_W-1:0] exp_bx,
    input wire                 exp_orbit,

    // only the track cuts are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`TQV_CFG_W-1:0] cfg_bank0,
    input wire [`TQV_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */

    // headers to tq_pv_ctrl
    output wire [          `TQV_NLINK-1:0] hdr_valid,
    output wire [          `TQV_NLINK-1:0] hdr_orbit,
    output wire [`TQV_NLINK*`TQV_BX_W-1:0] hdr_bx,

    // merged lanes to tq_pv_hist
    output wire [`TQV_NLINK*`TQV_LANE_W-1:0] lanes,

    // status
    output wire [    `TQV_NLINK-1:0] stat_align_err,
    output wire [    `TQV_NLINK-1:0] stat_proto_err,
    output wire [`TQV_SEL_CNT_W-1:0] stat_sel_count
);

  localparam NLINK = `TQV_NLINK;
  localparam WT_W = `TQV_WT_W;
  localparam BIN_W = `TQV_BIN_W;
  localparam LANE_W = `TQV_LANE_W;

  // ===========================================================================
  // Cuts of the frame's epoch
  // ===========================================================================
  wire [ `TQV_PT_W-1:0] pt_min;
  wire [ `TQV_PT_W-1:0] pt_max;
  wire [`TQV_ETA_W-1:0] eta_max;

  assign pt_min  = frame_epoch ? cfg_bank1[`TQV_CFG_PT_MIN] : cfg_bank0[`TQV_CFG_PT_MIN];
  assign pt_max  = frame_epoch ? cfg_bank1[`TQV_CFG_PT_MAX] : cfg_bank0[`TQV_CFG_PT_MAX];
  assign eta_max = frame_epoch ? cfg_bank1[`TQV_CFG_ETA_MAX] : cfg_bank0[`TQV_CFG_ETA_MAX];

  // ===========================================================================
  // Links
  // ===========================================================================
  wire [      NLINK-1:0] sel_valid;
  wire [ NLINK*WT_W-1:0] sel_weight;
  wire [NLINK*BIN_W-1:0] sel_bin;

  genvar l;
  generate
    for (l = 0; l < NLINK; l = l + 1) begin : g_link
      tq_pv_ingress_link u_link (
          .clk        (clk),
          .rst_n      (rst_n),
          .s_tvalid   (s_trk_tvalid[l]),
          .s_tdata    (s_trk_tdata[l*64+:64]),
          .s_tlast    (s_trk_tlast[l]),
          .s_tuser    (s_trk_tuser[l]),
          .frame_on   (frame_on),
          .frame_cycle(frame_cycle),
          .exp_bx     (exp_bx),
          .exp_orbit  (exp_orbit),
          .pt_min     (pt_min),
          .pt_max     (pt_max),
          .eta_max    (eta_max),
          .hdr_valid  (hdr_valid[l]),
          .hdr_orbit  (hdr_orbit[l]),
          .hdr_bx     (hdr_bx[l*`TQV_BX_W+:`TQV_BX_W]),
          .align_err  (stat_align_err[l]),
          .proto_err  (stat_proto_err[l]),
          .sel_valid  (sel_valid[l]),
          .sel_weight (sel_weight[l*WT_W+:WT_W]),
          .sel_bin    (sel_bin[l*BIN_W+:BIN_W])
      );
    end
  endgenerate

  // ===========================================================================
  // Same-bin merge
  // ===========================================================================
  wire [ WT_W-1:0] weight0;
  wire [ WT_W-1:0] weight1;
  wire [ WT_W-1:0] weight2;
  wire [BIN_W-1:0] bin0;
  wire [BIN_W-1:0] bin1;
  wire [BIN_W-1:0] bin2;
  wire             same01;
  wire             same02;
  wire             same12;
  wire             keep1;
  wire             keep2;
  wire [ WT_W-1:0] sum0;
  wire [ WT_W-1:0] sum1;

  assign weight0 = sel_valid[0] ? sel_weight[0*WT_W+:WT_W] : {WT_W{1'b0}};
  assign weight1 = sel_valid[1] ? sel_weight[1*WT_W+:WT_W] : {WT_W{1'b0}};
  assign weight2 = sel_valid[2] ? sel_weight[2*WT_W+:WT_W] : {WT_W{1'b0}};
  assign bin0    = sel_bin[0*BIN_W+:BIN_W];
  assign bin1    = sel_bin[1*BIN_W+:BIN_W];
  assign bin2    = sel_bin[2*BIN_W+:BIN_W];

  assign same01  = sel_valid[0] & sel_valid[1] & (bin0 == bin1);
  assign same02  = sel_valid[0] & sel_valid[2] & (bin0 == bin2);
  assign same12  = sel_valid[1] & sel_valid[2] & (bin1 == bin2);
  assign keep1   = sel_valid[1] & ~same01;
  assign keep2   = sel_valid[2] & ~same02 & ~same12;

  // three weights of at most 16383 fit the 16-bit sum
  assign sum0    = weight0 + (same01 ? weight1 : {WT_W{1'b0}}) + (same02 ? weight2 : {WT_W{1'b0}});
  assign sum1    = weight1 + (same12 ? weight2 : {WT_W{1'b0}});

  reg [LANE_W-1:0] lane0_reg;
  reg [LANE_W-1:0] lane1_reg;
  reg [LANE_W-1:0] lane2_reg;
  reg [LANE_W-1:0] lane0_next;
  reg [LANE_W-1:0] lane1_next;
  reg [LANE_W-1:0] lane2_next;

  // a cleared lane is all zero
  always @* begin
    lane0_next = {LANE_W{1'b0}};
    lane1_next = {LANE_W{1'b0}};
    lane2_next = {LANE_W{1'b0}};
    if (sel_valid[0]) begin
      lane0_next[`TQV_LANE_VALID] = 1'b1;
      lane0_next[`TQV_LANE_BIN]   = bin0;
      lane0_next[`TQV_LANE_WT]    = sum0;
    end
    if (keep1) begin
      lane1_next[`TQV_LANE_VALID] = 1'b1;
      lane1_next[`TQV_LANE_BIN]   = bin1;
      lane1_next[`TQV_LANE_WT]    = sum1;
    end
    if (keep2) begin
      lane2_next[`TQV_LANE_VALID] = 1'b1;
      lane2_next[`TQV_LANE_BIN]   = bin2;
      lane2_next[`TQV_LANE_WT]    = weight2;
    end
  end

  // ===========================================================================
  // Lane and count registers
  // ===========================================================================
  reg [`TQV_SEL_CNT_W-1:0] sel_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane0_reg     <= {LANE_W{1'b0}};
      lane1_reg     <= {LANE_W{1'b0}};
      lane2_reg     <= {LANE_W{1'b0}};
      sel_count_reg <= {`TQV_SEL_CNT_W{1'b0}};
    end else begin
      lane0_reg     <= lane0_next;
      lane1_reg     <= lane1_next;
      lane2_reg     <= lane2_next;
      sel_count_reg <= {1'b0, sel_valid[0]} + {1'b0, sel_valid[1]} + {1'b0, sel_valid[2]};
    end
  end

  assign lanes          = {lane2_reg, lane1_reg, lane0_reg};
  assign stat_sel_count = sel_count_reg;

endmodule
