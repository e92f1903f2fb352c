// =============================================================================
// tq_pfc.v : sector particle-flow and PUPPI correlator top level
// =============================================================================
`include "tq_defs.vh"

module tq_pfc (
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

    // hadronic cluster links
    input wire        s_had0_tvalid,
    input wire [63:0] s_had0_tdata,
    input wire        s_had0_tlast,
    input wire        s_had0_tuser,
    input wire        s_had1_tvalid,
    input wire [63:0] s_had1_tdata,
    input wire        s_had1_tlast,
    input wire        s_had1_tuser,

    // EM cluster links
    input wire        s_em0_tvalid,
    input wire [63:0] s_em0_tdata,
    input wire        s_em0_tlast,
    input wire        s_em0_tuser,
    input wire        s_em1_tvalid,
    input wire [63:0] s_em1_tdata,
    input wire        s_em1_tlast,
    input wire        s_em1_tuser,

    // muon link
    input wire        s_mu_tvalid,
    input wire [63:0] s_mu_tdata,
    input wire        s_mu_tlast,
    input wire        s_mu_tuser,

    // vertex link
    input wire        s_vtx_tvalid,
    input wire [63:0] s_vtx_tdata,
    input wire        s_vtx_tlast,

    // candidate streams
    output wire        m_pf0_tvalid,
    output wire [63:0] m_pf0_tdata,
    output wire        m_pf0_tlast,
    output wire        m_pf0_tuser,
    output wire        m_pf1_tvalid,
    output wire [63:0] m_pf1_tdata,
    output wire        m_pf1_tlast,
    output wire        m_pf1_tuser,
    output wire        m_pf2_tvalid,
    output wire [63:0] m_pf2_tdata,
    output wire        m_pf2_tlast,
    output wire        m_pf2_tuser,

    // APB4 slave
    input  wire                   psel,
    input  wire                   penable,
    input  wire                   pwrite,
    input  wire [           11:0] paddr,
    input  wire [           31:0] pwdata,
    input  wire [            3:0] pstrb,
    input  wire [`TQ_PPROT_W-1:0] pprot,
    output wire [           31:0] prdata,
    output wire                   pready,
    output wire                   pslverr
);

  // ===========================================================================
  // Control and configuration
  // ===========================================================================
  wire                                        dp_rst_n;
  wire [                       `TQ_CFG_W-1:0] cfg_bank0;
  wire [                       `TQ_CFG_W-1:0] cfg_bank1;

  wire                                        ing_run;
  wire                                        ing_hdr;
  wire [                       `TQ_TAG_W-1:0] ing_tag;
  wire [                        `TQ_BX_W-1:0] ing_bx_exp;
  wire                                        ing_orbit_exp;

  wire                                        rb_rd;
  wire [                    `TQ_REGION_W-1:0] rb_rd_region;
  wire [                       `TQ_TAG_W-1:0] rb_rd_tag;

  wire                                        link_start;
  wire [                    `TQ_REGION_W-1:0] link_region;
  wire [                       `TQ_TAG_W-1:0] link_tag;

  wire                                        vtx_open;
  wire [                       `TQ_TAG_W-1:0] vtx_open_tag;
  wire [                        `TQ_BX_W-1:0] vtx_open_bx;
  wire                                        vtx_freeze;
  wire [                       `TQ_TAG_W-1:0] vtx_freeze_tag;
  wire                                        vtx_start;
  wire [                    `TQ_REGION_W-1:0] vtx_region;
  wire [                       `TQ_TAG_W-1:0] vtx_tag;
  wire                                        vtx_rel;
  wire [                    `TQ_REGION_W-1:0] vtx_rel_region;
  wire [                       `TQ_TAG_W-1:0] vtx_rel_tag;

  wire                                        puppi_start;
  wire [                    `TQ_REGION_W-1:0] puppi_region;
  wire [                       `TQ_TAG_W-1:0] puppi_tag;

  wire                                        out_start;
  wire [                    `TQ_REGION_W-1:0] out_region;
  wire [                       `TQ_TAG_W-1:0] out_tag;
  wire                                        out_hdr_valid;
  wire [                                63:0] out_hdr_word;

  // ===========================================================================
  // Status from the units
  // ===========================================================================
  wire [                       `TQ_NPORT-1:0] hdr_valid;
  wire [                       `TQ_NPORT-1:0] hdr_orbit;
  wire [              `TQ_NPORT*`TQ_BX_W-1:0] hdr_bx;

  wire                                        ing_evt_valid;
  wire [                       `TQ_TAG_W-1:0] ing_evt_tag;
  wire                                        ing_evt_link_err;
  wire [                      `TQ_DROP_W-1:0] ing_evt_drop_trk;
  wire [                      `TQ_DROP_W-1:0] ing_evt_drop_had;
  wire [                      `TQ_DROP_W-1:0] ing_evt_drop_em;
  wire [                      `TQ_DROP_W-1:0] ing_evt_drop_mu;
  wire [                       `TQ_NPORT-1:0] ing_stat_align_err;
  wire [                       `TQ_NPORT-1:0] ing_stat_proto_err;
  wire [                       `TQ_OOS_W-1:0] ing_stat_oos;

  wire                                        vtx_frz_valid;
  wire [                       `TQ_TAG_W-1:0] vtx_frz_tag;
  wire [                        `TQ_Z0_W-1:0] vtx_frz_z0;
  wire                                        vtx_frz_missing;
  wire                                        vtx_stat_late;
  wire                                        vtx_stat_unmatched;
  wire                                        vtx_stat_dup;

  wire                                        out_stat_valid;
  wire [                     `TQ_TRUNC_W-1:0] out_stat_trunc;

  // ===========================================================================
  // Hand-off buses
  // ===========================================================================
  wire                                        lane_sof;
  wire [                       `TQ_TAG_W-1:0] lane_tag;
  wire [`TQ_NREG*`TQ_NTRK_LINK*`TQ_TRK_W-1:0] lane_trk;
  wire [          `TQ_NREG*`TQ_NTRK_LINK-1:0] lane_trk_valid;
  wire [ `TQ_NREG*`TQ_NHAD_LINK*`TQ_CL_W-1:0] lane_had;
  wire [          `TQ_NREG*`TQ_NHAD_LINK-1:0] lane_had_valid;
  wire [  `TQ_NREG*`TQ_NEM_LINK*`TQ_CL_W-1:0] lane_em;
  wire [           `TQ_NREG*`TQ_NEM_LINK-1:0] lane_em_valid;
  wire [  `TQ_NREG*`TQ_NMU_LINK*`TQ_CL_W-1:0] lane_mu;
  wire [           `TQ_NREG*`TQ_NMU_LINK-1:0] lane_mu_valid;

  wire                                        rb_valid;
  wire [                    `TQ_REGION_W-1:0] rb_region;
  wire [                       `TQ_TAG_W-1:0] rb_tag;
  wire [                   `TQ_TRK_BUS_W-1:0] rb_trk;
  wire [                        `TQ_NTRK-1:0] rb_trk_valid;
  wire [                   `TQ_HAD_BUS_W-1:0] rb_had;
  wire [                        `TQ_NHAD-1:0] rb_had_valid;
  wire [                    `TQ_EM_BUS_W-1:0] rb_em;
  wire [                         `TQ_NEM-1:0] rb_em_valid;
  wire [                    `TQ_MU_BUS_W-1:0] rb_mu;
  wire [                         `TQ_NMU-1:0] rb_mu_valid;

  wire                                        lk_valid;
  wire [                    `TQ_REGION_W-1:0] lk_region;
  wire [                       `TQ_TAG_W-1:0] lk_tag;
  wire [                    `TQ_CH_BUS_W-1:0] lk_ch;
  wire [                    `TQ_NE_BUS_W-1:0] lk_ne;

  wire                                        va_valid;
  wire [                    `TQ_REGION_W-1:0] va_region;
  wire [                       `TQ_TAG_W-1:0] va_tag;
  wire [                       `TQ_TAG_W-1:0] va_vtx_tag;
  wire [                        `TQ_Z0_W-1:0] va_z0;
  wire                                        va_vtx_missing;
  wire [                    `TQ_CH_BUS_W-1:0] va_ch;
  wire [                    `TQ_NE_BUS_W-1:0] va_ne;

  wire                                        pp_valid;
  wire [                    `TQ_REGION_W-1:0] pp_region;
  wire [                       `TQ_TAG_W-1:0] pp_tag;
  wire [                    `TQ_CH_BUS_W-1:0] pp_ch;
  wire [                    `TQ_NE_BUS_W-1:0] pp_ne;

  // ===========================================================================
  // Units
  // ===========================================================================
  tq_ctrl u_ctrl (
      .clk               (clk),
      .aresetn           (aresetn),
      .presetn           (presetn),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .hdr_valid         (hdr_valid),
      .hdr_orbit         (hdr_orbit),
      .hdr_bx            (hdr_bx),
      .ing_evt_valid     (ing_evt_valid),
      .ing_evt_tag       (ing_evt_tag),
      .ing_evt_link_err  (ing_evt_link_err),
      .ing_evt_drop_trk  (ing_evt_drop_trk),
      .ing_evt_drop_had  (ing_evt_drop_had),
      .ing_evt_drop_em   (ing_evt_drop_em),
      .ing_evt_drop_mu   (ing_evt_drop_mu),
      .ing_stat_align_err(ing_stat_align_err),
      .ing_stat_proto_err(ing_stat_proto_err),
      .ing_stat_oos      (ing_stat_oos),
      .vtx_frz_valid     (vtx_frz_valid),
      .vtx_frz_tag       (vtx_frz_tag),
      .vtx_frz_z0        (vtx_frz_z0),
      .vtx_frz_missing   (vtx_frz_missing),
      .vtx_stat_late     (vtx_stat_late),
      .vtx_stat_unmatched(vtx_stat_unmatched),
      .vtx_stat_dup      (vtx_stat_dup),
      .out_stat_valid    (out_stat_valid),
      .out_stat_trunc    (out_stat_trunc),
      .dp_rst_n          (dp_rst_n),
      .cfg_bank0         (cfg_bank0),
      .cfg_bank1         (cfg_bank1),
      .ing_run           (ing_run),
      .ing_hdr           (ing_hdr),
      .ing_tag           (ing_tag),
      .ing_bx_exp        (ing_bx_exp),
      .ing_orbit_exp     (ing_orbit_exp),
      .rb_rd             (rb_rd),
      .rb_rd_region      (rb_rd_region),
      .rb_rd_tag         (rb_rd_tag),
      .link_start        (link_start),
      .link_region       (link_region),
      .link_tag          (link_tag),
      .vtx_open          (vtx_open),
      .vtx_open_tag      (vtx_open_tag),
      .vtx_open_bx       (vtx_open_bx),
      .vtx_freeze        (vtx_freeze),
      .vtx_freeze_tag    (vtx_freeze_tag),
      .vtx_start         (vtx_start),
      .vtx_region        (vtx_region),
      .vtx_tag           (vtx_tag),
      .vtx_rel           (vtx_rel),
      .vtx_rel_region    (vtx_rel_region),
      .vtx_rel_tag       (vtx_rel_tag),
      .puppi_start       (puppi_start),
      .puppi_region      (puppi_region),
      .puppi_tag         (puppi_tag),
      .out_start         (out_start),
      .out_region        (out_region),
      .out_tag           (out_tag),
      .out_hdr_valid     (out_hdr_valid),
      .out_hdr_word      (out_hdr_word)
  );

  tq_ingress u_ingress (
      .clk               (clk),
      .rst_n             (dp_rst_n),
      .s_trk0_tvalid     (s_trk0_tvalid),
      .s_trk0_tdata      (s_trk0_tdata),
      .s_trk0_tlast      (s_trk0_tlast),
      .s_trk0_tuser      (s_trk0_tuser),
      .s_trk1_tvalid     (s_trk1_tvalid),
      .s_trk1_tdata      (s_trk1_tdata),
      .s_trk1_tlast      (s_trk1_tlast),
      .s_trk1_tuser      (s_trk1_tuser),
      .s_trk2_tvalid     (s_trk2_tvalid),
      .s_trk2_tdata      (s_trk2_tdata),
      .s_trk2_tlast      (s_trk2_tlast),
      .s_trk2_tuser      (s_trk2_tuser),
      .s_had0_tvalid     (s_had0_tvalid),
      .s_had0_tdata      (s_had0_tdata),
      .s_had0_tlast      (s_had0_tlast),
      .s_had0_tuser      (s_had0_tuser),
      .s_had1_tvalid     (s_had1_tvalid),
      .s_had1_tdata      (s_had1_tdata),
      .s_had1_tlast      (s_had1_tlast),
      .s_had1_tuser      (s_had1_tuser),
      .s_em0_tvalid      (s_em0_tvalid),
      .s_em0_tdata       (s_em0_tdata),
      .s_em0_tlast       (s_em0_tlast),
      .s_em0_tuser       (s_em0_tuser),
      .s_em1_tvalid      (s_em1_tvalid),
      .s_em1_tdata       (s_em1_tdata),
      .s_em1_tlast       (s_em1_tlast),
      .s_em1_tuser       (s_em1_tuser),
      .s_mu_tvalid       (s_mu_tvalid),
      .s_mu_tdata        (s_mu_tdata),
      .s_mu_tlast        (s_mu_tlast),
      .s_mu_tuser        (s_mu_tuser),
      .cfg_bank0         (cfg_bank0),
      .cfg_bank1         (cfg_bank1),
      .ing_run           (ing_run),
      .ing_hdr           (ing_hdr),
      .ing_tag           (ing_tag),
      .ing_bx_exp        (ing_bx_exp),
      .ing_orbit_exp     (ing_orbit_exp),
      .hdr_valid         (hdr_valid),
      .hdr_orbit         (hdr_orbit),
      .hdr_bx            (hdr_bx),
      .lane_sof          (lane_sof),
      .lane_tag          (lane_tag),
      .lane_trk          (lane_trk),
      .lane_trk_valid    (lane_trk_valid),
      .lane_had          (lane_had),
      .lane_had_valid    (lane_had_valid),
      .lane_em           (lane_em),
      .lane_em_valid     (lane_em_valid),
      .lane_mu           (lane_mu),
      .lane_mu_valid     (lane_mu_valid),
      .ing_evt_valid     (ing_evt_valid),
      .ing_evt_tag       (ing_evt_tag),
      .ing_evt_link_err  (ing_evt_link_err),
      .ing_evt_drop_trk  (ing_evt_drop_trk),
      .ing_evt_drop_had  (ing_evt_drop_had),
      .ing_evt_drop_em   (ing_evt_drop_em),
      .ing_evt_drop_mu   (ing_evt_drop_mu),
      .ing_stat_align_err(ing_stat_align_err),
      .ing_stat_proto_err(ing_stat_proto_err),
      .ing_stat_oos      (ing_stat_oos)
  );

  tq_regbuf u_regbuf (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .lane_sof      (lane_sof),
      .lane_tag      (lane_tag),
      .lane_trk      (lane_trk),
      .lane_trk_valid(lane_trk_valid),
      .lane_had      (lane_had),
      .lane_had_valid(lane_had_valid),
      .lane_em       (lane_em),
      .lane_em_valid (lane_em_valid),
      .lane_mu       (lane_mu),
      .lane_mu_valid (lane_mu_valid),
      .rb_rd         (rb_rd),
      .rb_rd_region  (rb_rd_region),
      .rb_rd_tag     (rb_rd_tag),
      .rb_valid      (rb_valid),
      .rb_region     (rb_region),
      .rb_tag        (rb_tag),
      .rb_trk        (rb_trk),
      .rb_trk_valid  (rb_trk_valid),
      .rb_had        (rb_had),
      .rb_had_valid  (rb_had_valid),
      .rb_em         (rb_em),
      .rb_em_valid   (rb_em_valid),
      .rb_mu         (rb_mu),
      .rb_mu_valid   (rb_mu_valid)
  );

  tq_link u_link (
      .clk         (clk),
      .rst_n       (dp_rst_n),
      .cfg_bank0   (cfg_bank0),
      .cfg_bank1   (cfg_bank1),
      .link_start  (link_start),
      .link_region (link_region),
      .link_tag    (link_tag),
      .rb_trk      (rb_trk),
      .rb_trk_valid(rb_trk_valid),
      .rb_had      (rb_had),
      .rb_had_valid(rb_had_valid),
      .rb_em       (rb_em),
      .rb_em_valid (rb_em_valid),
      .rb_mu       (rb_mu),
      .rb_mu_valid (rb_mu_valid),
      .lk_valid    (lk_valid),
      .lk_region   (lk_region),
      .lk_tag      (lk_tag),
      .lk_ch       (lk_ch),
      .lk_ne       (lk_ne)
  );

  tq_vtxassoc u_vtxassoc (
      .clk               (clk),
      .rst_n             (dp_rst_n),
      .cfg_bank0         (cfg_bank0),
      .cfg_bank1         (cfg_bank1),
      .s_vtx_tvalid      (s_vtx_tvalid),
      .s_vtx_tdata       (s_vtx_tdata),
      .s_vtx_tlast       (s_vtx_tlast),
      .vtx_open          (vtx_open),
      .vtx_open_tag      (vtx_open_tag),
      .vtx_open_bx       (vtx_open_bx),
      .vtx_freeze        (vtx_freeze),
      .vtx_freeze_tag    (vtx_freeze_tag),
      .vtx_start         (vtx_start),
      .vtx_region        (vtx_region),
      .vtx_tag           (vtx_tag),
      .vtx_rel           (vtx_rel),
      .vtx_rel_region    (vtx_rel_region),
      .vtx_rel_tag       (vtx_rel_tag),
      .lk_ch             (lk_ch),
      .lk_ne             (lk_ne),
      .va_valid          (va_valid),
      .va_region         (va_region),
      .va_tag            (va_tag),
      .va_vtx_tag        (va_vtx_tag),
      .va_z0             (va_z0),
      .va_vtx_missing    (va_vtx_missing),
      .va_ch             (va_ch),
      .va_ne             (va_ne),
      .vtx_frz_valid     (vtx_frz_valid),
      .vtx_frz_tag       (vtx_frz_tag),
      .vtx_frz_z0        (vtx_frz_z0),
      .vtx_frz_missing   (vtx_frz_missing),
      .vtx_stat_late     (vtx_stat_late),
      .vtx_stat_unmatched(vtx_stat_unmatched),
      .vtx_stat_dup      (vtx_stat_dup)
  );

  tq_puppi u_puppi (
      .clk         (clk),
      .rst_n       (dp_rst_n),
      .cfg_bank0   (cfg_bank0),
      .cfg_bank1   (cfg_bank1),
      .puppi_start (puppi_start),
      .puppi_region(puppi_region),
      .puppi_tag   (puppi_tag),
      .va_ch       (va_ch),
      .va_ne       (va_ne),
      .pp_valid    (pp_valid),
      .pp_region   (pp_region),
      .pp_tag      (pp_tag),
      .pp_ch       (pp_ch),
      .pp_ne       (pp_ne)
  );

  tq_outsort u_outsort (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .cfg_bank0     (cfg_bank0),
      .cfg_bank1     (cfg_bank1),
      .out_start     (out_start),
      .out_region    (out_region),
      .out_tag       (out_tag),
      .pp_ch         (pp_ch),
      .pp_ne         (pp_ne),
      .out_hdr_valid (out_hdr_valid),
      .out_hdr_word  (out_hdr_word),
      .m_pf0_tvalid  (m_pf0_tvalid),
      .m_pf0_tdata   (m_pf0_tdata),
      .m_pf0_tlast   (m_pf0_tlast),
      .m_pf0_tuser   (m_pf0_tuser),
      .m_pf1_tvalid  (m_pf1_tvalid),
      .m_pf1_tdata   (m_pf1_tdata),
      .m_pf1_tlast   (m_pf1_tlast),
      .m_pf1_tuser   (m_pf1_tuser),
      .m_pf2_tvalid  (m_pf2_tvalid),
      .m_pf2_tdata   (m_pf2_tdata),
      .m_pf2_tlast   (m_pf2_tlast),
      .m_pf2_tuser   (m_pf2_tuser),
      .out_stat_valid(out_stat_valid),
      .out_stat_trunc(out_stat_trunc)
  );

endmodule
