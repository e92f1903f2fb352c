// =============================================================================
// tq_ctrl.v : frame, schedule, configuration and APB registers
// =============================================================================
`include "tq_defs.vh"
`include "tq_cdf_defaults.vh"

module tq_ctrl #(
    parameter APB_ADDR_W = 12,
    parameter APB_DATA_W = 32,
    parameter WORD_W     = 64
) (
    input wire clk,
    input wire aresetn,
    input wire presetn,

    // APB4 slave
    input  wire                    psel,
    input  wire                    penable,
    input  wire                    pwrite,
    input  wire [  APB_ADDR_W-1:0] paddr,
    input  wire [  APB_DATA_W-1:0] pwdata,
    input  wire [APB_DATA_W/8-1:0] pstrb,
    // protection is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `TQ_PPROT_W-1:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [  APB_DATA_W-1:0] prdata,
    output wire                    pready,
    output wire                    pslverr,

    // status from the units
    input wire [         `TQ_NPORT-1:0] hdr_valid,
    input wire [         `TQ_NPORT-1:0] hdr_orbit,
    input wire [`TQ_NPORT*`TQ_BX_W-1:0] hdr_bx,
    input wire                          ing_evt_valid,
    input wire [         `TQ_TAG_W-1:0] ing_evt_tag,
    input wire                          ing_evt_link_err,
    input wire [        `TQ_DROP_W-1:0] ing_evt_drop_trk,
    input wire [        `TQ_DROP_W-1:0] ing_evt_drop_had,
    input wire [        `TQ_DROP_W-1:0] ing_evt_drop_em,
    input wire [        `TQ_DROP_W-1:0] ing_evt_drop_mu,
    input wire [         `TQ_NPORT-1:0] ing_stat_align_err,
    input wire [         `TQ_NPORT-1:0] ing_stat_proto_err,
    input wire [         `TQ_OOS_W-1:0] ing_stat_oos,
    input wire                          vtx_frz_valid,
    input wire [         `TQ_TAG_W-1:0] vtx_frz_tag,
    input wire [          `TQ_Z0_W-1:0] vtx_frz_z0,
    input wire                          vtx_frz_missing,
    input wire                          vtx_stat_late,
    input wire                          vtx_stat_unmatched,
    input wire                          vtx_stat_dup,
    input wire                          out_stat_valid,
    input wire [       `TQ_TRUNC_W-1:0] out_stat_trunc,

    // datapath control
    output wire                    dp_rst_n,
    output wire [   `TQ_CFG_W-1:0] cfg_bank0,
    output wire [   `TQ_CFG_W-1:0] cfg_bank1,
    output wire                    ing_run,
    output wire                    ing_hdr,
    output wire [   `TQ_TAG_W-1:0] ing_tag,
    output wire [    `TQ_BX_W-1:0] ing_bx_exp,
    output wire                    ing_orbit_exp,
    output wire                    rb_rd,
    output wire [`TQ_REGION_W-1:0] rb_rd_region,
    output wire [   `TQ_TAG_W-1:0] rb_rd_tag,
    output wire                    link_start,
    output wire [`TQ_REGION_W-1:0] link_region,
    output wire [   `TQ_TAG_W-1:0] link_tag,
    output wire                    vtx_open,
    output wire [   `TQ_TAG_W-1:0] vtx_open_tag,
    output wire [    `TQ_BX_W-1:0] vtx_open_bx,
    output wire                    vtx_freeze,
    output wire [   `TQ_TAG_W-1:0] vtx_freeze_tag,
    output wire                    vtx_start,
    output wire [`TQ_REGION_W-1:0] vtx_region,
    output wire [   `TQ_TAG_W-1:0] vtx_tag,
    output wire                    vtx_rel,
    output wire [`TQ_REGION_W-1:0] vtx_rel_region,
    output wire [   `TQ_TAG_W-1:0] vtx_rel_tag,
    output wire                    puppi_start,
    output wire [`TQ_REGION_W-1:0] puppi_region,
    output wire [   `TQ_TAG_W-1:0] puppi_tag,
    output wire                    out_start,
    output wire [`TQ_REGION_W-1:0] out_region,
    output wire [   `TQ_TAG_W-1:0] out_tag,
    output wire                    out_hdr_valid,
    output wire [      WORD_W-1:0] out_hdr_word
);

  localparam STAT_N = 10 + 2 * `TQ_NPORT;
  localparam CNT_W = 32;
  localparam HIST = 4;
  localparam PHASE_W = 6;
  localparam PORT_W = 3;

  // ===========================================================================
  // Configuration defaults
  // ===========================================================================
  wire [`TQ_CFG_W-1:0] cfg_default;

  assign cfg_default[`TQ_CFG_PHI_CTR]   = `TQ_DEF_PHI_CTR;
  assign cfg_default[`TQ_CFG_R_HAD]     = `TQ_DEF_R_HAD;
  assign cfg_default[`TQ_CFG_R_EM]      = `TQ_DEF_R_EM;
  assign cfg_default[`TQ_CFG_R_MU]      = `TQ_DEF_R_MU;
  assign cfg_default[`TQ_CFG_R_PMIN]    = `TQ_DEF_R_PMIN;
  assign cfg_default[`TQ_CFG_R_PMAX]    = `TQ_DEF_R_PMAX;
  assign cfg_default[`TQ_CFG_EM_THR]    = `TQ_DEF_EM_THR;
  assign cfg_default[`TQ_CFG_Z0_WIN]    = `TQ_DEF_Z0_WIN;
  assign cfg_default[`TQ_CFG_Z0_DEF]    = `TQ_DEF_Z0_DEF;
  assign cfg_default[`TQ_CFG_ETA_FWD]   = `TQ_DEF_ETA_FWD;
  assign cfg_default[`TQ_CFG_C_MED]     = `TQ_DEF_C_MED;
  assign cfg_default[`TQ_CFG_C_IRMS]    = `TQ_DEF_C_IRMS;
  assign cfg_default[`TQ_CFG_C_PTCUT]   = `TQ_DEF_C_PTCUT;
  assign cfg_default[`TQ_CFG_F_MED]     = `TQ_DEF_F_MED;
  assign cfg_default[`TQ_CFG_F_IRMS]    = `TQ_DEF_F_IRMS;
  assign cfg_default[`TQ_CFG_F_PTCUT]   = `TQ_DEF_F_PTCUT;
  assign cfg_default[`TQ_CFG_ORBIT_LEN] = `TQ_ORBIT_LEN_DEF;

  genvar i;
  generate
    for (i = 0; i < `TQ_RES_N; i = i + 1) begin : g_res
      localparam [`TQ_RES_EW-1:0] RES = `TQ_DEF_RES_BASE + `TQ_DEF_RES_STEP * i;
      assign cfg_default[`TQ_CFG_RES(i)] = RES;
    end
  endgenerate

  assign cfg_default[`TQ_CFG_CDF(0)]  = `TQ_DEF_CDF_0;
  assign cfg_default[`TQ_CFG_CDF(1)]  = `TQ_DEF_CDF_1;
  assign cfg_default[`TQ_CFG_CDF(2)]  = `TQ_DEF_CDF_2;
  assign cfg_default[`TQ_CFG_CDF(3)]  = `TQ_DEF_CDF_3;
  assign cfg_default[`TQ_CFG_CDF(4)]  = `TQ_DEF_CDF_4;
  assign cfg_default[`TQ_CFG_CDF(5)]  = `TQ_DEF_CDF_5;
  assign cfg_default[`TQ_CFG_CDF(6)]  = `TQ_DEF_CDF_6;
  assign cfg_default[`TQ_CFG_CDF(7)]  = `TQ_DEF_CDF_7;
  assign cfg_default[`TQ_CFG_CDF(8)]  = `TQ_DEF_CDF_8;
  assign cfg_default[`TQ_CFG_CDF(9)]  = `TQ_DEF_CDF_9;
  assign cfg_default[`TQ_CFG_CDF(10)] = `TQ_DEF_CDF_10;
  assign cfg_default[`TQ_CFG_CDF(11)] = `TQ_DEF_CDF_11;
  assign cfg_default[`TQ_CFG_CDF(12)] = `TQ_DEF_CDF_12;
  assign cfg_default[`TQ_CFG_CDF(13)] = `TQ_DEF_CDF_13;
  assign cfg_default[`TQ_CFG_CDF(14)] = `TQ_DEF_CDF_14;
  assign cfg_default[`TQ_CFG_CDF(15)] = `TQ_DEF_CDF_15;
  assign cfg_default[`TQ_CFG_CDF(16)] = `TQ_DEF_CDF_16;

  // ===========================================================================
  // Resets
  // ===========================================================================
  wire resync;

  assign dp_rst_n = aresetn & ~resync;

  // ===========================================================================
  // Registers and banks
  // ===========================================================================
  wire [   `TQ_CFG_W-1:0] stage;
  wire                    commit;
  wire [      PORT_W-1:0] ref_port;
  wire                    snapshot;
  wire                    epoch;
  wire                    aligned;
  wire [ `TQ_EVNUM_W-1:0] event_count;
  wire [ `TQ_EVNUM_W-1:0] orbit_count;
  wire [STAT_N*CNT_W-1:0] counts;
  wire [      STAT_N-1:0] sticky;
  wire                    clear_all;
  wire [      STAT_N-1:0] count_clear;
  wire [      STAT_N-1:0] sticky_clear;

  tq_ctrl_regs #(
      .STAT_N(STAT_N),
      .CNT_W (CNT_W),
      .ADDR_W(APB_ADDR_W),
      .DATA_W(APB_DATA_W),
      .PORT_W(PORT_W)
  ) u_regs (
      .clk         (clk),
      .presetn     (presetn),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .cfg_default (cfg_default),
      .snapshot    (snapshot),
      .epoch       (epoch),
      .aligned     (aligned),
      .event_count (event_count),
      .orbit_count (orbit_count),
      .counts      (counts),
      .sticky      (sticky),
      .stage       (stage),
      .commit      (commit),
      .ref_port    (ref_port),
      .resync      (resync),
      .clear_all   (clear_all),
      .count_clear (count_clear),
      .sticky_clear(sticky_clear)
  );

  tq_ctrl_cfg u_cfg (
      .clk        (clk),
      .aresetn    (aresetn),
      .presetn    (presetn),
      .cfg_default(cfg_default),
      .stage      (stage),
      .snapshot   (snapshot),
      .epoch      (epoch),
      .cfg_bank0  (cfg_bank0),
      .cfg_bank1  (cfg_bank1)
  );

  tq_ctrl_status #(
      .STAT_N(STAT_N),
      .CNT_W (CNT_W)
  ) u_status (
      .clk               (clk),
      .rst_n             (presetn),
      .clear_all         (clear_all),
      .count_clear       (count_clear),
      .sticky_clear      (sticky_clear),
      .ing_evt_valid     (ing_evt_valid),
      .ing_evt_drop_trk  (ing_evt_drop_trk),
      .ing_evt_drop_had  (ing_evt_drop_had),
      .ing_evt_drop_em   (ing_evt_drop_em),
      .ing_evt_drop_mu   (ing_evt_drop_mu),
      .ing_stat_align_err(ing_stat_align_err),
      .ing_stat_proto_err(ing_stat_proto_err),
      .ing_stat_oos      (ing_stat_oos),
      .vtx_frz_valid     (vtx_frz_valid),
      .vtx_frz_missing   (vtx_frz_missing),
      .vtx_stat_late     (vtx_stat_late),
      .vtx_stat_unmatched(vtx_stat_unmatched),
      .vtx_stat_dup      (vtx_stat_dup),
      .out_stat_valid    (out_stat_valid),
      .out_stat_trunc    (out_stat_trunc),
      .counts            (counts),
      .sticky            (sticky)
  );

  // ===========================================================================
  // Frame and alignment
  // ===========================================================================
  wire [`TQ_ORBIT_LEN_W-1:0] orbit_len;
  wire                       hdr_now;
  wire [      `TQ_TAG_W-1:0] tag_now;
  wire [       `TQ_BX_W-1:0] bx_now;
  wire                       orbit_now;
  wire [    `TQ_EVNUM_W-1:0] event_now;
  wire [        PHASE_W-1:0] phase_next;
  wire [ HIST*`TQ_TAG_W-1:0] hist_next;
  wire [           HIST-1:0] hist_valid_next;

  assign orbit_len = epoch ? cfg_bank1[`TQ_CFG_ORBIT_LEN] : cfg_bank0[`TQ_CFG_ORBIT_LEN];

  tq_ctrl_frame #(
      .HIST   (HIST),
      .PHASE_W(PHASE_W),
      .PORT_W (PORT_W)
  ) u_frame (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .ref_port       (ref_port),
      .hdr_valid      (hdr_valid),
      .hdr_orbit      (hdr_orbit),
      .hdr_bx         (hdr_bx),
      .commit         (commit),
      .epoch          (epoch),
      .orbit_len      (orbit_len),
      .run            (ing_run),
      .hdr_now        (hdr_now),
      .tag_now        (tag_now),
      .bx_now         (bx_now),
      .orbit_now      (orbit_now),
      .event_now      (event_now),
      .snapshot       (snapshot),
      .aligned        (aligned),
      .event_count    (event_count),
      .orbit_count    (orbit_count),
      .phase_next     (phase_next),
      .hist_next      (hist_next),
      .hist_valid_next(hist_valid_next)
  );

  assign ing_hdr       = hdr_now;
  assign ing_tag       = tag_now;
  assign ing_bx_exp    = bx_now;
  assign ing_orbit_exp = orbit_now;
  assign vtx_open      = hdr_now;
  assign vtx_open_tag  = tag_now;
  assign vtx_open_bx   = bx_now;

  // ===========================================================================
  // Schedule
  // ===========================================================================
  // single-region strobes carry region 0
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`TQ_REGION_W-1:0] freeze_region;
  wire [`TQ_REGION_W-1:0] fetch_region;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    fetch;
  wire [   `TQ_TAG_W-1:0] fetch_tag;

  tq_ctrl_strobe #(
      .TIME   (`TQ_T_RB_RD),
      .REGIONS(`TQ_NREG),
      .HIST   (HIST),
      .PHASE_W(PHASE_W)
  ) u_rb_rd (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .phase_next     (phase_next),
      .hist_next      (hist_next),
      .hist_valid_next(hist_valid_next),
      .strobe         (rb_rd),
      .region         (rb_rd_region),
      .tag            (rb_rd_tag)
  );

  tq_ctrl_strobe #(
      .TIME   (`TQ_T_LINK_IN),
      .REGIONS(`TQ_NREG),
      .HIST   (HIST),
      .PHASE_W(PHASE_W)
  ) u_link (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .phase_next     (phase_next),
      .hist_next      (hist_next),
      .hist_valid_next(hist_valid_next),
      .strobe         (link_start),
      .region         (link_region),
      .tag            (link_tag)
  );

  tq_ctrl_strobe #(
      .TIME   (`TQ_T_VTX_FREEZE),
      .REGIONS(1),
      .HIST   (HIST),
      .PHASE_W(PHASE_W)
  ) u_freeze (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .phase_next     (phase_next),
      .hist_next      (hist_next),
      .hist_valid_next(hist_valid_next),
      .strobe         (vtx_freeze),
      .region         (freeze_region),
      .tag            (vtx_freeze_tag)
  );

  tq_ctrl_strobe #(
      .TIME   (`TQ_T_VTX_IN),
      .REGIONS(`TQ_NREG),
      .HIST   (HIST),
      .PHASE_W(PHASE_W)
  ) u_vtx_start (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .phase_next     (phase_next),
      .hist_next      (hist_next),
      .hist_valid_next(hist_valid_next),
      .strobe         (vtx_start),
      .region         (vtx_region),
      .tag            (vtx_tag)
  );

  tq_ctrl_strobe #(
      .TIME   (`TQ_T_VTX_REL),
      .REGIONS(`TQ_NREG),
      .HIST   (HIST),
      .PHASE_W(PHASE_W)
  ) u_vtx_rel (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .phase_next     (phase_next),
      .hist_next      (hist_next),
      .hist_valid_next(hist_valid_next),
      .strobe         (vtx_rel),
      .region         (vtx_rel_region),
      .tag            (vtx_rel_tag)
  );

  tq_ctrl_strobe #(
      .TIME   (`TQ_T_PUPPI_IN),
      .REGIONS(`TQ_NREG),
      .HIST   (HIST),
      .PHASE_W(PHASE_W)
  ) u_puppi (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .phase_next     (phase_next),
      .hist_next      (hist_next),
      .hist_valid_next(hist_valid_next),
      .strobe         (puppi_start),
      .region         (puppi_region),
      .tag            (puppi_tag)
  );

  tq_ctrl_strobe #(
      .TIME   (`TQ_T_OUT_IN),
      .REGIONS(`TQ_NREG),
      .HIST   (HIST),
      .PHASE_W(PHASE_W)
  ) u_out (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .phase_next     (phase_next),
      .hist_next      (hist_next),
      .hist_valid_next(hist_valid_next),
      .strobe         (out_start),
      .region         (out_region),
      .tag            (out_tag)
  );

  // The header is read from the ring one cycle early and registered.
  tq_ctrl_strobe #(
      .TIME   (`TQ_T_OUT_HDR_REQ - 1),
      .REGIONS(1),
      .HIST   (HIST),
      .PHASE_W(PHASE_W)
  ) u_fetch (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .phase_next     (phase_next),
      .hist_next      (hist_next),
      .hist_valid_next(hist_valid_next),
      .strobe         (fetch),
      .region         (fetch_region),
      .tag            (fetch_tag)
  );

  // ===========================================================================
  // Output header
  // ===========================================================================
  tq_ctrl_hdr #(
      .WORD_W(WORD_W)
  ) u_hdr (
      .clk             (clk),
      .rst_n           (dp_rst_n),
      .hdr_now         (hdr_now),
      .tag_now         (tag_now),
      .bx_now          (bx_now),
      .orbit_now       (orbit_now),
      .event_now       (event_now),
      .ing_evt_valid   (ing_evt_valid),
      .ing_evt_tag     (ing_evt_tag),
      .ing_evt_link_err(ing_evt_link_err),
      .ing_evt_drop_trk(ing_evt_drop_trk),
      .ing_evt_drop_had(ing_evt_drop_had),
      .ing_evt_drop_em (ing_evt_drop_em),
      .ing_evt_drop_mu (ing_evt_drop_mu),
      .vtx_frz_valid   (vtx_frz_valid),
      .vtx_frz_tag     (vtx_frz_tag),
      .vtx_frz_z0      (vtx_frz_z0),
      .vtx_frz_missing (vtx_frz_missing),
      .fetch           (fetch),
      .fetch_tag       (fetch_tag),
      .out_hdr_valid   (out_hdr_valid),
      .out_hdr_word    (out_hdr_word)
  );

endmodule
