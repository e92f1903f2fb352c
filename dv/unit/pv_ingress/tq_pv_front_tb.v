// =============================================================================
// tq_pv_front_tb.v : tq_pv_ingress and tq_pv_hist bench wrapper
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pv_front_tb (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [            `TQV_NLINK-1:0] s_trk_tvalid,
    input  wire [         `TQV_NLINK*64-1:0] s_trk_tdata,
    input  wire [            `TQV_NLINK-1:0] s_trk_tlast,
    input  wire [            `TQV_NLINK-1:0] s_trk_tuser,
    input  wire                              frame_on,
    input  wire [                       5:0] frame_cycle,
    input  wire                              frame_epoch,
    input  wire [             `TQV_BX_W-1:0] exp_bx,
    input  wire                              exp_orbit,
    input  wire [            `TQV_CFG_W-1:0] cfg_bank0,
    input  wire [            `TQV_CFG_W-1:0] cfg_bank1,
    input  wire                              copy,
    output wire [            `TQV_NLINK-1:0] hdr_valid,
    output wire [            `TQV_NLINK-1:0] hdr_orbit,
    output wire [  `TQV_NLINK*`TQV_BX_W-1:0] hdr_bx,
    output wire [`TQV_NLINK*`TQV_LANE_W-1:0] lanes,
    output wire [            `TQV_NLINK-1:0] stat_align_err,
    output wire [            `TQV_NLINK-1:0] stat_proto_err,
    output wire [        `TQV_SEL_CNT_W-1:0] stat_sel_count,
    output wire [ `TQV_NBIN*`TQV_HIST_W-1:0] search
);

  tq_pv_ingress u_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_trk_tvalid  (s_trk_tvalid),
      .s_trk_tdata   (s_trk_tdata),
      .s_trk_tlast   (s_trk_tlast),
      .s_trk_tuser   (s_trk_tuser),
      .frame_on      (frame_on),
      .frame_cycle   (frame_cycle),
      .frame_epoch   (frame_epoch),
      .exp_bx        (exp_bx),
      .exp_orbit     (exp_orbit),
      .cfg_bank0     (cfg_bank0),
      .cfg_bank1     (cfg_bank1),
      .hdr_valid     (hdr_valid),
      .hdr_orbit     (hdr_orbit),
      .hdr_bx        (hdr_bx),
      .lanes         (lanes),
      .stat_align_err(stat_align_err),
      .stat_proto_err(stat_proto_err),
      .stat_sel_count(stat_sel_count)
  );

  tq_pv_hist u_hist (
      .clk   (clk),
      .rst_n (rst_n),
      .lanes (lanes),
      .copy  (copy),
      .search(search)
  );

endmodule
