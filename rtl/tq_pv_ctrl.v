// =============================================================================
// tq_pv_ctrl.v : tq_pvfind alignment, schedule, registers and status
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pv_ctrl #(
    parameter APB_ADDR_W = 12,
    parameter APB_DATA_W = 32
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
    input  wire [`TQV_PPROT_W-1:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [  APB_DATA_W-1:0] prdata,
    output wire                    pready,
    output wire                    pslverr,

    // registered link headers
    input wire [          `TQV_NLINK-1:0] hdr_valid,
    input wire [          `TQV_NLINK-1:0] hdr_orbit,
    input wire [`TQV_NLINK*`TQV_BX_W-1:0] hdr_bx,

    // unit status
    input wire [    `TQV_NLINK-1:0] stat_align_err,
    input wire [    `TQV_NLINK-1:0] stat_proto_err,
    input wire [`TQV_SEL_CNT_W-1:0] stat_sel_count,
    input wire                      stat_no_vtx,
    input wire                      stat_vtx_sent,

    // datapath control
    output wire                  dp_rst_n,
    output wire                  frame_on,
    output wire [           5:0] frame_cycle,
    output wire                  frame_epoch,
    output wire [ `TQV_BX_W-1:0] exp_bx,
    output wire                  exp_orbit,
    output wire                  hist_copy,
    output wire                  peak_start,
    output wire [`TQV_TAG_W-1:0] peak_tag,
    output wire [`TQV_CFG_W-1:0] cfg_bank0,
    output wire [`TQV_CFG_W-1:0] cfg_bank1
);

  localparam CNT_W = 32;
  localparam HIST = 2;
  localparam PHASE_W = 6;

  // ===========================================================================
  // Configuration defaults
  // ===========================================================================
  wire [`TQV_CFG_W-1:0] cfg_default;

  assign cfg_default[`TQV_CFG_PT_MIN]    = `TQV_DEF_PT_MIN;
  assign cfg_default[`TQV_CFG_PT_MAX]    = `TQV_DEF_PT_MAX;
  assign cfg_default[`TQV_CFG_ETA_MAX]   = `TQV_DEF_ETA_MAX;
  assign cfg_default[`TQV_CFG_WIN]       = `TQV_DEF_WIN;
  assign cfg_default[`TQV_CFG_PEAK_MIN]  = `TQV_DEF_PEAK_MIN;
  assign cfg_default[`TQV_CFG_ORBIT_LEN] = `TQV_DEF_ORBIT_LEN;

  // ===========================================================================
  // Resets
  // ===========================================================================
  wire resync;

  assign dp_rst_n = aresetn & ~resync;

  // ===========================================================================
  // Registers and banks
  // ===========================================================================
  wire [       `TQV_CFG_W-1:0] stage;
  wire                         commit;
  wire [      `TQV_PORT_W-1:0] ref_port;
  wire                         snapshot;
  wire                         epoch;
  wire                         aligned;
  wire [     `TQV_EVNUM_W-1:0] event_count;
  wire [     `TQV_EVNUM_W-1:0] orbit_count;
  wire [`TQV_NCOUNT*CNT_W-1:0] counts;
  wire [      `TQV_NCOUNT-1:0] sticky;
  wire                         clear_all;
  wire [      `TQV_NCOUNT-1:0] count_clear;
  wire [      `TQV_NCOUNT-1:0] sticky_clear;

  tq_pv_ctrl_regs #(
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

  tq_ctrl_cfg #(
      .CFG_W(`TQV_CFG_W)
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

  tq_pv_ctrl_status #(
      .CNT_W(CNT_W)
  ) u_status (
      .clk         (clk),
      .rst_n       (presetn),
      .clear_all   (clear_all),
      .count_clear (count_clear),
      .sticky_clear(sticky_clear),
      .align_err   (stat_align_err),
      .proto_err   (stat_proto_err),
      .no_vtx      (stat_no_vtx),
      .vtx_sent    (stat_vtx_sent),
      .sel_count   (stat_sel_count),
      .counts      (counts),
      .sticky      (sticky)
  );

  // ===========================================================================
  // Frame and alignment
  // ===========================================================================
  wire [`TQV_ORBIT_LEN_W-1:0] orbit_len;
  wire [         PHASE_W-1:0] phase_next;
  wire [ HIST*`TQV_TAG_W-1:0] hist_next;
  wire [            HIST-1:0] hist_valid_next;

  // the event start and its tag are read only by the checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        hdr_now;
  wire [      `TQV_TAG_W-1:0] tag_now;
  /* verilator lint_on UNUSEDSIGNAL */

  assign orbit_len = epoch ? cfg_bank1[`TQV_CFG_ORBIT_LEN] : cfg_bank0[`TQV_CFG_ORBIT_LEN];

  tq_pv_ctrl_frame #(
      .HIST   (HIST),
      .PHASE_W(PHASE_W)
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
      .frame_on       (frame_on),
      .frame_cycle    (frame_cycle),
      .hdr_now        (hdr_now),
      .tag_now        (tag_now),
      .bx_now         (exp_bx),
      .orbit_now      (exp_orbit),
      .snapshot       (snapshot),
      .aligned        (aligned),
      .event_count    (event_count),
      .orbit_count    (orbit_count),
      .phase_next     (phase_next),
      .hist_next      (hist_next),
      .hist_valid_next(hist_valid_next)
  );

  assign frame_epoch = epoch ^ snapshot;

  // ===========================================================================
  // Schedule
  // ===========================================================================
  // Both strobes are single, so their region outputs stay unloaded.  The
  // copy tag is read only by the checkers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  copy_region;
  wire                  peak_region;
  wire [`TQV_TAG_W-1:0] copy_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  tq_ctrl_strobe #(
      .TIME      (`TQV_T_COPY),
      .T_HDR     (`TQV_T_ING_HDR),
      .FRAME     (`TQV_FRAME),
      .REGIONS   (1),
      .REGION_CYC(`TQV_FRAME),
      .HIST      (HIST),
      .PHASE_W   (PHASE_W),
      .REGION_W  (1),
      .TAG_W     (`TQV_TAG_W)
  ) u_copy (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .phase_next     (phase_next),
      .hist_next      (hist_next),
      .hist_valid_next(hist_valid_next),
      .strobe         (hist_copy),
      .region         (copy_region),
      .tag            (copy_tag)
  );

  tq_ctrl_strobe #(
      .TIME      (`TQV_T_PEAK),
      .T_HDR     (`TQV_T_ING_HDR),
      .FRAME     (`TQV_FRAME),
      .REGIONS   (1),
      .REGION_CYC(`TQV_FRAME),
      .HIST      (HIST),
      .PHASE_W   (PHASE_W),
      .REGION_W  (1),
      .TAG_W     (`TQV_TAG_W)
  ) u_peak (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .phase_next     (phase_next),
      .hist_next      (hist_next),
      .hist_valid_next(hist_valid_next),
      .strobe         (peak_start),
      .region         (peak_region),
      .tag            (peak_tag)
  );

endmodule
