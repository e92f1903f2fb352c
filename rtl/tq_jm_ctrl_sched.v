// =============================================================================
// tq_jm_ctrl_sched.v : event history and the unit strobes
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_ctrl_sched #(
    parameter HIST   = 4,
    parameter BEAT_W = 6
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  hdr,
    input  wire [`TQJ_TAG_W-1:0] tag_now,
    input  wire [    BEAT_W-1:0] beat_next,
    output wire                  met_start,
    output wire                  cone_load,
    output wire                  cone_load_sel,
    output wire [`TQJ_TAG_W-1:0] cone_load_tag,
    output wire                  rank_next,
    output wire [`TQJ_TAG_W-1:0] rank_tag_next,
    output wire                  os_rank,
    output wire                  os_rank_sel,
    output wire                  stat_take
);

  // ===========================================================================
  // Event history
  // ===========================================================================
  reg  [HIST*`TQJ_TAG_W-1:0] hist_reg;
  reg  [           HIST-1:0] hist_valid_reg;
  wire [HIST*`TQJ_TAG_W-1:0] hist_next;
  wire [           HIST-1:0] hist_valid_next;

  assign hist_next = hdr ? {hist_reg[(HIST-1)*`TQJ_TAG_W-1:0], tag_now} : hist_reg;
  assign hist_valid_next = hdr ? {hist_valid_reg[HIST-2:0], 1'b1} : hist_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hist_reg       <= {(HIST * `TQJ_TAG_W) {1'b0}};
      hist_valid_reg <= {HIST{1'b0}};
    end else begin
      hist_reg       <= hist_next;
      hist_valid_reg <= hist_valid_next;
    end
  end

  // ===========================================================================
  // Strobes
  // ===========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  met_region;
  wire [`TQJ_TAG_W-1:0] met_tag;
  wire                  load_region;
  wire                  fetch_region;
  wire                  rank_region;
  wire [`TQJ_TAG_W-1:0] rank_tag;
  wire                  take_region;
  wire [`TQJ_TAG_W-1:0] take_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  tq_ctrl_strobe #(
      .TIME      (`TQJ_T_MET_START),
      .T_HDR     (`TQJ_T_ING_HDR),
      .FRAME     (`TQJ_FRAME),
      .REGIONS   (1),
      .HIST      (HIST),
      .PHASE_W   (BEAT_W),
      .REGION_W  (1),
      .TAG_W     (`TQJ_TAG_W),
      .RESET_MASK(0)
  ) u_met (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase_next     (beat_next),
      .hist_next      (hist_next),
      .hist_valid_next(hist_valid_next),
      .strobe         (met_start),
      .region         (met_region),
      .tag            (met_tag)
  );

  tq_ctrl_strobe #(
      .TIME      (`TQJ_T_LOAD),
      .T_HDR     (`TQJ_T_ING_HDR),
      .FRAME     (`TQJ_FRAME),
      .REGIONS   (1),
      .HIST      (HIST),
      .PHASE_W   (BEAT_W),
      .REGION_W  (1),
      .TAG_W     (`TQJ_TAG_W),
      .RESET_MASK(0)
  ) u_load (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase_next     (beat_next),
      .hist_next      (hist_next),
      .hist_valid_next(hist_valid_next),
      .strobe         (cone_load),
      .region         (load_region),
      .tag            (cone_load_tag)
  );

  // header fields fetched one cycle ahead of os_rank
  tq_ctrl_strobe #(
      .TIME      (`TQJ_T_RANK - 1),
      .T_HDR     (`TQJ_T_ING_HDR),
      .FRAME     (`TQJ_FRAME),
      .REGIONS   (1),
      .HIST      (HIST),
      .PHASE_W   (BEAT_W),
      .REGION_W  (1),
      .TAG_W     (`TQJ_TAG_W),
      .RESET_MASK(0)
  ) u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase_next     (beat_next),
      .hist_next      (hist_next),
      .hist_valid_next(hist_valid_next),
      .strobe         (rank_next),
      .region         (fetch_region),
      .tag            (rank_tag_next)
  );

  tq_ctrl_strobe #(
      .TIME      (`TQJ_T_RANK),
      .T_HDR     (`TQJ_T_ING_HDR),
      .FRAME     (`TQJ_FRAME),
      .REGIONS   (1),
      .HIST      (HIST),
      .PHASE_W   (BEAT_W),
      .REGION_W  (1),
      .TAG_W     (`TQJ_TAG_W),
      .RESET_MASK(0)
  ) u_rank (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase_next     (beat_next),
      .hist_next      (hist_next),
      .hist_valid_next(hist_valid_next),
      .strobe         (os_rank),
      .region         (rank_region),
      .tag            (rank_tag)
  );

  // The output stage reports its flags on the output header cycle.
  tq_ctrl_strobe #(
      .TIME      (`TQJ_LATENCY),
      .T_HDR     (`TQJ_T_ING_HDR),
      .FRAME     (`TQJ_FRAME),
      .REGIONS   (1),
      .HIST      (HIST),
      .PHASE_W   (BEAT_W),
      .REGION_W  (1),
      .TAG_W     (`TQJ_TAG_W),
      .RESET_MASK(0)
  ) u_take (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase_next     (beat_next),
      .hist_next      (hist_next),
      .hist_valid_next(hist_valid_next),
      .strobe         (stat_take),
      .region         (take_region),
      .tag            (take_tag)
  );

  // even events go to engine 0
  assign cone_load_sel = cone_load_tag[0];
  assign os_rank_sel   = rank_tag[0];

endmodule
