// =============================================================================
// tq_jetmet.v : sector seeded-cone jet and missing-energy finder top
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jetmet (
    input wire clk,
    input wire aresetn,
    input wire presetn,

    // candidate streams
    input wire        s_pf0_tvalid,
    input wire [63:0] s_pf0_tdata,
    input wire        s_pf0_tlast,
    input wire        s_pf0_tuser,
    input wire        s_pf1_tvalid,
    input wire [63:0] s_pf1_tdata,
    input wire        s_pf1_tlast,
    input wire        s_pf1_tuser,
    input wire        s_pf2_tvalid,
    input wire [63:0] s_pf2_tdata,
    input wire        s_pf2_tlast,
    input wire        s_pf2_tuser,

    // jet and missing-energy stream
    output wire        m_jet_tvalid,
    output wire [63:0] m_jet_tdata,
    output wire        m_jet_tlast,
    output wire        m_jet_tuser,

    // APB4 slave
    input  wire                    psel,
    input  wire                    penable,
    input  wire                    pwrite,
    input  wire [            11:0] paddr,
    input  wire [            31:0] pwdata,
    input  wire [             3:0] pstrb,
    input  wire [`TQJ_PPROT_W-1:0] pprot,
    output wire [            31:0] prdata,
    output wire                    pready,
    output wire                    pslverr
);

  // ---------------------------------------------------------------------------
  // Hand-off nets
  // ---------------------------------------------------------------------------
  wire                                dp_rst_n;
  wire [            `TQJ_NSTREAM-1:0] ing_hdr_seen;
  wire [         `TQJ_NSTREAM*64-1:0] ing_hdr_word;
  wire [            `TQJ_NSTREAM-1:0] ing_proto_err;
  wire                                ing_active;
  wire [                         5:0] ing_beat;
  wire                                epoch;
  wire [              `TQJ_CFG_W-1:0] cfg_bank0;
  wire [              `TQJ_CFG_W-1:0] cfg_bank1;
  wire                                met_start;
  wire                                cone_load;
  wire                                cone_load_sel;
  wire [              `TQJ_TAG_W-1:0] cone_load_tag;
  wire                                os_rank;
  wire                                os_rank_sel;
  wire [            `TQJ_HINFO_W-1:0] os_hinfo;
  wire                                os_stat_jet_trunc;
  wire                                os_stat_jet_sat;
  wire                                os_stat_met_sat;
  wire [  `TQJ_NCAND*`TQJ_CAND_W-1:0] fill_bank;
  wire                                met_lane_valid;
  wire [`TQJ_NSTREAM*`TQJ_LANE_W-1:0] met_lanes;
  wire [             `TQJ_METR_W-1:0] met_result;
  wire [    `TQJ_NJET*`TQJ_JET_W-1:0] cone_jets;
  wire                                cone_trunc;

  // ---------------------------------------------------------------------------
  // Control, schedule and registers
  // ---------------------------------------------------------------------------
  tq_jm_ctrl u_ctrl (
      .clk              (clk),
      .aresetn          (aresetn),
      .presetn          (presetn),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .dp_rst_n         (dp_rst_n),
      .ing_hdr_seen     (ing_hdr_seen),
      .ing_hdr_word     (ing_hdr_word),
      .ing_proto_err    (ing_proto_err),
      .ing_active       (ing_active),
      .ing_beat         (ing_beat),
      .epoch            (epoch),
      .cfg_bank0        (cfg_bank0),
      .cfg_bank1        (cfg_bank1),
      .met_start        (met_start),
      .cone_load        (cone_load),
      .cone_load_sel    (cone_load_sel),
      .cone_load_tag    (cone_load_tag),
      .os_rank          (os_rank),
      .os_rank_sel      (os_rank_sel),
      .os_hinfo         (os_hinfo),
      .os_stat_jet_trunc(os_stat_jet_trunc),
      .os_stat_jet_sat  (os_stat_jet_sat),
      .os_stat_met_sat  (os_stat_met_sat)
  );

  // ---------------------------------------------------------------------------
  // Frame checks and fill bank
  // ---------------------------------------------------------------------------
  tq_jm_ingress u_ingress (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .s_pf0_tvalid  (s_pf0_tvalid),
      .s_pf0_tdata   (s_pf0_tdata),
      .s_pf0_tlast   (s_pf0_tlast),
      .s_pf0_tuser   (s_pf0_tuser),
      .s_pf1_tvalid  (s_pf1_tvalid),
      .s_pf1_tdata   (s_pf1_tdata),
      .s_pf1_tlast   (s_pf1_tlast),
      .s_pf1_tuser   (s_pf1_tuser),
      .s_pf2_tvalid  (s_pf2_tvalid),
      .s_pf2_tdata   (s_pf2_tdata),
      .s_pf2_tlast   (s_pf2_tlast),
      .s_pf2_tuser   (s_pf2_tuser),
      .ing_active    (ing_active),
      .ing_beat      (ing_beat),
      .epoch         (epoch),
      .cfg_bank0     (cfg_bank0),
      .cfg_bank1     (cfg_bank1),
      .ing_hdr_seen  (ing_hdr_seen),
      .ing_hdr_word  (ing_hdr_word),
      .ing_proto_err (ing_proto_err),
      .fill_bank     (fill_bank),
      .met_lane_valid(met_lane_valid),
      .met_lanes     (met_lanes)
  );

  // ---------------------------------------------------------------------------
  // Cone engines
  // ---------------------------------------------------------------------------
  tq_jm_cone u_cone (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .fill_bank    (fill_bank),
      .cone_load    (cone_load),
      .cone_load_sel(cone_load_sel),
      .cone_load_tag(cone_load_tag),
      .cfg_bank0    (cfg_bank0),
      .cfg_bank1    (cfg_bank1),
      .os_rank      (os_rank),
      .os_rank_sel  (os_rank_sel),
      .cone_jets    (cone_jets),
      .cone_trunc   (cone_trunc)
  );

  // ---------------------------------------------------------------------------
  // Missing energy
  // ---------------------------------------------------------------------------
  tq_jm_met u_met (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .met_start     (met_start),
      .met_lane_valid(met_lane_valid),
      .met_lanes     (met_lanes),
      .met_result    (met_result)
  );

  // ---------------------------------------------------------------------------
  // Ranking and output frame
  // ---------------------------------------------------------------------------
  tq_jm_outsort u_outsort (
      .clk              (clk),
      .rst_n            (dp_rst_n),
      .os_rank          (os_rank),
      .os_hinfo         (os_hinfo),
      .cfg_bank0        (cfg_bank0),
      .cfg_bank1        (cfg_bank1),
      .cone_jets        (cone_jets),
      .cone_trunc       (cone_trunc),
      .met_result       (met_result),
      .m_jet_tvalid     (m_jet_tvalid),
      .m_jet_tdata      (m_jet_tdata),
      .m_jet_tlast      (m_jet_tlast),
      .m_jet_tuser      (m_jet_tuser),
      .os_stat_jet_trunc(os_stat_jet_trunc),
      .os_stat_jet_sat  (os_stat_jet_sat),
      .os_stat_met_sat  (os_stat_met_sat)
  );

endmodule
