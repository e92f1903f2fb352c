// =============================================================================
// tq_jm_ctrl.v : tq_jetmet alignment, schedule, registers and status
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_ctrl #(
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
    input  wire [`TQJ_PPROT_W-1:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [  APB_DATA_W-1:0] prdata,
    output wire                    pready,
    output wire                    pslverr,

    // datapath reset
    output wire dp_rst_n,

    // ingress
    input  wire [       `TQJ_NSTREAM-1:0] ing_hdr_seen,
    input  wire [`TQJ_NSTREAM*WORD_W-1:0] ing_hdr_word,
    input  wire [       `TQJ_NSTREAM-1:0] ing_proto_err,
    output wire                           ing_active,
    output wire [                    5:0] ing_beat,

    // configuration
    output wire                  epoch,
    output wire [`TQJ_CFG_W-1:0] cfg_bank0,
    output wire [`TQJ_CFG_W-1:0] cfg_bank1,

    // schedule
    output wire                    met_start,
    output wire                    cone_load,
    output wire                    cone_load_sel,
    output wire [  `TQJ_TAG_W-1:0] cone_load_tag,
    output wire                    os_rank,
    output wire                    os_rank_sel,
    output wire [`TQJ_HINFO_W-1:0] os_hinfo,

    // output stage status
    input wire os_stat_jet_trunc,
    input wire os_stat_jet_sat,
    input wire os_stat_met_sat
);

  localparam CNT_W = 32;
  localparam HIST = 4;
  localparam BEAT_W = 6;

  // ===========================================================================
  // Configuration defaults
  // ===========================================================================
  wire [`TQJ_CFG_W-1:0] cfg_default;

  assign cfg_default[`TQJ_CFG_SEED_THR]  = `TQJ_DEF_SEED_THR;
  assign cfg_default[`TQJ_CFG_CONE_R]    = `TQJ_DEF_CONE_R;
  assign cfg_default[`TQJ_CFG_JET_THR]   = `TQJ_DEF_JET_THR;
  assign cfg_default[`TQJ_CFG_ETA_MAX]   = `TQJ_DEF_ETA_MAX;
  assign cfg_default[`TQJ_CFG_ORBIT_LEN] = `TQJ_DEF_ORBIT_LEN;

  // ===========================================================================
  // Resets
  // ===========================================================================
  wire resync;

  assign dp_rst_n = aresetn & ~resync;

  // ===========================================================================
  // Registers and banks
  // ===========================================================================
  wire [       `TQJ_CFG_W-1:0] stage;
  wire                         commit;
  wire                         snapshot;
  wire                         aligned;
  wire [     `TQJ_EVNUM_W-1:0] event_now;
  wire [     `TQJ_EVNUM_W-1:0] orbit_count;
  wire [`TQJ_NCOUNT*CNT_W-1:0] counts;
  wire [      `TQJ_NCOUNT-1:0] sticky;
  wire                         clear_all;
  wire [      `TQJ_NCOUNT-1:0] count_clear;
  wire [      `TQJ_NCOUNT-1:0] sticky_clear;

  tq_jm_ctrl_regs #(
      .CNT_W (CNT_W),
      .ADDR_W(APB_ADDR_W),
      .DATA_W(APB_DATA_W)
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
      .event_count (event_now),
      .orbit_count (orbit_count),
      .counts      (counts),
      .sticky      (sticky),
      .stage       (stage),
      .commit      (commit),
      .resync      (resync),
      .clear_all   (clear_all),
      .count_clear (count_clear),
      .sticky_clear(sticky_clear)
  );

  tq_ctrl_cfg #(
      .CFG_W(`TQJ_CFG_W)
  ) u_cfg (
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

  // ===========================================================================
  // Frame, alignment and header check
  // ===========================================================================
  wire [`TQJ_ORBIT_LEN_W-1:0] orbit_len;
  wire [          BEAT_W-1:0] beat_next;
  wire                        hdr;
  wire [      `TQJ_TAG_W-1:0] tag_now;
  wire [       `TQJ_BX_W-1:0] bx_now;
  wire                        orbit_now;
  wire [    `TQJ_NSTREAM-1:0] align_err_now;
  wire                        vtx_miss_now;
  wire                        in_trunc_now;
  wire                        link_err_now;
  wire [    `TQJ_NSTREAM-1:0] align_err;

  assign orbit_len = epoch ? cfg_bank1[`TQJ_CFG_ORBIT_LEN] : cfg_bank0[`TQJ_CFG_ORBIT_LEN];

  tq_jm_ctrl_frame #(
      .BEAT_W(BEAT_W),
      .WORD_W(WORD_W)
  ) u_frame (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .hdr_seen     (ing_hdr_seen),
      .hdr_word     (ing_hdr_word),
      .commit       (commit),
      .epoch        (epoch),
      .orbit_len    (orbit_len),
      .active       (ing_active),
      .beat         (ing_beat),
      .beat_next    (beat_next),
      .hdr          (hdr),
      .snapshot     (snapshot),
      .aligned      (aligned),
      .tag_now      (tag_now),
      .bx_now       (bx_now),
      .orbit_now    (orbit_now),
      .event_now    (event_now),
      .align_err_now(align_err_now),
      .vtx_miss_now (vtx_miss_now),
      .in_trunc_now (in_trunc_now),
      .link_err_now (link_err_now),
      .orbit_count  (orbit_count),
      .align_err    (align_err)
  );

  // ===========================================================================
  // Schedule
  // ===========================================================================
  wire                  rank_next;
  wire [`TQJ_TAG_W-1:0] rank_tag_next;
  wire                  stat_take;

  tq_jm_ctrl_sched #(
      .HIST  (HIST),
      .BEAT_W(BEAT_W)
  ) u_sched (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .hdr          (hdr),
      .tag_now      (tag_now),
      .beat_next    (beat_next),
      .met_start    (met_start),
      .cone_load    (cone_load),
      .cone_load_sel(cone_load_sel),
      .cone_load_tag(cone_load_tag),
      .rank_next    (rank_next),
      .rank_tag_next(rank_tag_next),
      .os_rank      (os_rank),
      .os_rank_sel  (os_rank_sel),
      .stat_take    (stat_take)
  );

  // ===========================================================================
  // Events in flight
  // ===========================================================================
  tq_jm_ctrl_event u_event (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .hdr          (hdr),
      .tag_now      (tag_now),
      .bx_now       (bx_now),
      .orbit_now    (orbit_now),
      .event_now    (event_now),
      .align_err_now(align_err_now),
      .vtx_miss_now (vtx_miss_now),
      .in_trunc_now (in_trunc_now),
      .link_err_now (link_err_now),
      .proto_err    (ing_proto_err),
      .fetch        (rank_next),
      .fetch_tag    (rank_tag_next),
      .hinfo        (os_hinfo)
  );

  // ===========================================================================
  // Status
  // ===========================================================================
  // Output stage flags count only on the output header cycle of an event.
  tq_jm_ctrl_status #(
      .CNT_W(CNT_W)
  ) u_status (
      .clk         (clk),
      .rst_n       (presetn),
      .clear_all   (clear_all),
      .count_clear (count_clear),
      .sticky_clear(sticky_clear),
      .align_err   (align_err),
      .proto_err   (ing_proto_err),
      .jet_trunc   (os_stat_jet_trunc & stat_take),
      .jet_sat     (os_stat_jet_sat & stat_take),
      .met_sat     (os_stat_met_sat & stat_take),
      .counts      (counts),
      .sticky      (sticky)
  );

endmodule
