// =============================================================================
// tq_jm_met_chk.sv : bound assertions for tq_jm_met
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_met_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   met_start,
    input logic                   met_lane_valid,
    input logic                   acc_first,
    input logic                   close_reg,
    input logic                   go,
    input logic                   result_load,
    input logic [`TQJ_METR_W-1:0] met_result
);

  localparam int FRAME = `TQJ_FRAME;
  localparam int LAST_LANE = `TQJ_BEAT_LAST - 1;

  // Offsets from met_start. The result register loads on the cycle before
  // T_RESULT, and tq_jm_outsort reads it on T_RANK.
  localparam int T_RESULT = `TQJ_T_RANK - `TQJ_FRAME / 2;
  localparam int LOAD_DELAY = T_RESULT - 1 - `TQJ_T_MET_START;
  localparam int FIRST_DELAY = 7;
  localparam int CLOSE_DELAY = LAST_LANE + FIRST_DELAY + 1;
  localparam int HIST = LOAD_DELAY;

  localparam logic signed [`TQJ_PHI_W-1:0] PHI_LOW = -`TQJ_PHI_HALF;
  localparam logic signed [`TQJ_PHI_W-1:0] PHI_HIGH = `TQJ_PHI_HALF - 1;
  localparam logic [`TQJ_PXY_W-1:0] PXY_MAX = {1'b0, {(`TQJ_PXY_W - 1) {1'b1}}};
  localparam logic [`TQJ_PXY_W-1:0] PXY_MIN = {1'b1, {(`TQJ_PXY_W - 1) {1'b0}}};

  // Simulation starts from random state, so nothing is checked before the
  // first reset.
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  // ===========================================================================
  // Start history
  // ===========================================================================
  // bit k: met_start k + 1 cycles ago, since the last reset
  logic [HIST-1:0] start_hist;

  always_ff @(posedge clk) begin
    if (!rst_n) start_hist <= '0;
    else start_hist <= {start_hist[HIST-2:0], met_start};
  end

  // verilog_format: off
  // ===========================================================================
  // Inputs
  // ===========================================================================
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      met_start |-> start_hist[FRAME-2:0] == '0);

  a_lane_window :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      met_lane_valid |-> met_start || start_hist[LAST_LANE-1:0] != '0);

  // ===========================================================================
  // Schedule
  // ===========================================================================
  a_first_time :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      acc_first == start_hist[FIRST_DELAY-1]);

  a_close_time :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      close_reg == start_hist[CLOSE_DELAY-1]);

  // the next event's lanes reach the sums only after the close
  a_close_before_restart :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      close_reg |-> !acc_first ##1 !acc_first);

  a_go_once :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      go |=> !go [* FRAME - 1]);

  a_load_time :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      result_load == start_hist[LOAD_DELAY-1]);

  // ===========================================================================
  // Result
  // ===========================================================================
  a_result_hold :
  assert property (@(posedge clk) disable iff (!armed)
      met_result != $past(met_result) |-> $past(result_load) || $past(!rst_n));

  a_angle_range :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      $signed(met_result[`TQJ_METR_PHI]) >= PHI_LOW
      && $signed(met_result[`TQJ_METR_PHI]) <= PHI_HIGH);

  a_empty_event :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      met_result[`TQJ_METR_SUMET] == '0 |-> met_result == '0);

  a_sat_at_limit :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      met_result[`TQJ_METR_SAT]
      |-> met_result[`TQJ_METR_PX] inside {PXY_MAX, PXY_MIN}
      || met_result[`TQJ_METR_PY] inside {PXY_MAX, PXY_MIN}
      || met_result[`TQJ_METR_SUMET] == '1 || met_result[`TQJ_METR_MAG] == '1);
  // verilog_format: on

endmodule

bind tq_jm_met tq_jm_met_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .met_start     (met_start),
    .met_lane_valid(met_lane_valid),
    .acc_first     (acc_first),
    .close_reg     (close_reg),
    .go            (go),
    .result_load   (result_load),
    .met_result    (met_result)
);
