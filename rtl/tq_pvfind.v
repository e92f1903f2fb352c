// =============================================================================
// tq_pvfind.v : sector primary-vertex finder top
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pvfind (
    input wire clk,
    input wire aresetn,
    input wire presetn,

    // track links
    input wire        s_trk0_tvalid,
    input wire [63:0] s_trk0_tdata,
    input wire        s_trk0_tlast,
    input wire        s_trk0_tuser,
    input wire        s_trk1_tvalid,
    input wire [63:0] s_trk1_tdata,
    input wire        s_trk1_tlast,
    input wire        s_trk1_tuser,
    input wire        s_trk2_tvalid,
    input wire [63:0] s_trk2_tdata,
    input wire        s_trk2_tlast,
    input wire        s_trk2_tuser,

    // vertex stream
    output wire        m_vtx_tvalid,
    output wire [63:0] m_vtx_tdata,
    output wire        m_vtx_tlast,

    // APB4 slave
    input  wire                    psel,
    input  wire                    penable,
    input  wire                    pwrite,
    input  wire [            11:0] paddr,
    input  wire [            31:0] pwdata,
    input  wire [             3:0] pstrb,
    input  wire [`TQV_PPROT_W-1:0] pprot,
    output wire [            31:0] prdata,
    output wire                    pready,
    output wire                    pslverr
);

  // ---------------------------------------------------------------------------
  // Hand-off nets
  // ---------------------------------------------------------------------------
  wire                              dp_rst_n;
  wire [            `TQV_NLINK-1:0] s_trk_tvalid;
  wire [         `TQV_NLINK*64-1:0] s_trk_tdata;
  wire [            `TQV_NLINK-1:0] s_trk_tlast;
  wire [            `TQV_NLINK-1:0] s_trk_tuser;
  wire                              frame_on;
  wire [                       5:0] frame_cycle;
  wire                              frame_epoch;
  wire [             `TQV_BX_W-1:0] exp_bx;
  wire                              exp_orbit;
  wire [            `TQV_CFG_W-1:0] cfg_bank0;
  wire [            `TQV_CFG_W-1:0] cfg_bank1;
  wire [            `TQV_NLINK-1:0] hdr_valid;
  wire [            `TQV_NLINK-1:0] hdr_orbit;
  wire [  `TQV_NLINK*`TQV_BX_W-1:0] hdr_bx;
  wire [`TQV_NLINK*`TQV_LANE_W-1:0] lanes;
  wire [            `TQV_NLINK-1:0] stat_align_err;
  wire [            `TQV_NLINK-1:0] stat_proto_err;
  wire [        `TQV_SEL_CNT_W-1:0] stat_sel_count;
  wire                              hist_copy;
  wire [ `TQV_NBIN*`TQV_HIST_W-1:0] search;
  wire                              peak_start;
  wire [            `TQV_TAG_W-1:0] peak_tag;
  wire                              stat_no_vtx;
  wire                              stat_vtx_sent;

  assign s_trk_tvalid = {s_trk2_tvalid, s_trk1_tvalid, s_trk0_tvalid};
  assign s_trk_tdata  = {s_trk2_tdata, s_trk1_tdata, s_trk0_tdata};
  assign s_trk_tlast  = {s_trk2_tlast, s_trk1_tlast, s_trk0_tlast};
  assign s_trk_tuser  = {s_trk2_tuser, s_trk1_tuser, s_trk0_tuser};

  // ---------------------------------------------------------------------------
  // Control, schedule and registers
  // ---------------------------------------------------------------------------
  tq_pv_ctrl u_ctrl (
      .clk           (clk),
      .aresetn       (aresetn),
      .presetn       (presetn),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .hdr_valid     (hdr_valid),
      .hdr_orbit     (hdr_orbit),
      .hdr_bx        (hdr_bx),
      .stat_align_err(stat_align_err),
      .stat_proto_err(stat_proto_err),
      .stat_sel_count(stat_sel_count),
      .stat_no_vtx   (stat_no_vtx),
      .stat_vtx_sent (stat_vtx_sent),
      .dp_rst_n      (dp_rst_n),
      .frame_on      (frame_on),
      .frame_cycle   (frame_cycle),
      .frame_epoch   (frame_epoch),
      .exp_bx        (exp_bx),
      .exp_orbit     (exp_orbit),
      .hist_copy     (hist_copy),
      .peak_start    (peak_start),
      .peak_tag      (peak_tag),
      .cfg_bank0     (cfg_bank0),
      .cfg_bank1     (cfg_bank1)
  );

  // ---------------------------------------------------------------------------
  // Framing, selection and merge
  // ---------------------------------------------------------------------------
  tq_pv_ingress u_ingress (
      .clk           (clk),
      .rst_n         (dp_rst_n),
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

  // ---------------------------------------------------------------------------
  // Fill histogram and search copy
  // ---------------------------------------------------------------------------
  tq_pv_hist u_hist (
      .clk   (clk),
      .rst_n (dp_rst_n),
      .lanes (lanes),
      .copy  (hist_copy),
      .search(search)
  );

  // ---------------------------------------------------------------------------
  // Peak search and vertex word
  // ---------------------------------------------------------------------------
  tq_pv_peak u_peak (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .search       (search),
      .start        (peak_start),
      .start_tag    (peak_tag),
      .cfg_bank0    (cfg_bank0),
      .cfg_bank1    (cfg_bank1),
      .m_vtx_tvalid (m_vtx_tvalid),
      .m_vtx_tdata  (m_vtx_tdata),
      .m_vtx_tlast  (m_vtx_tlast),
      .stat_no_vtx  (stat_no_vtx),
      .stat_vtx_sent(stat_vtx_sent)
  );

endmodule
