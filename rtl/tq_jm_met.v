// =============================================================================
// tq_jm_met.v : missing transverse energy and sumET
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_met (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                met_start,
    input  wire                                met_lane_valid,
    input  wire [`TQJ_NSTREAM*`TQJ_LANE_W-1:0] met_lanes,
    output wire [             `TQJ_METR_W-1:0] met_result
);

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam NLANE = `TQJ_NSTREAM;
  localparam LANE_W = `TQJ_LANE_W;
  localparam PT_W = `TQJ_PT_W;
  localparam PXY_W = `TQJ_PXY_W;
  localparam SUMET_W = `TQJ_SUMET_W;
  localparam MET_W = `TQJ_MET_W;
  localparam PHI_W = `TQJ_PHI_W;

  // Sized for a full frame whatever TQJ_NRANK is, so the reduced build gives
  // the same sums.
  localparam NSLOT = `TQJ_NREG * `TQJ_NRANK_FRAME;
  localparam SLOT_BITS = $clog2(NSLOT);
  localparam TERM_W = PT_W + `TQJ_TRIG_W + 1;
  localparam PAIR_W = TERM_W + 1;
  localparam SUM_W = TERM_W + 2;
  localparam ACC_W = TERM_W + SLOT_BITS;
  localparam ET_W = PT_W + SLOT_BITS;
  localparam ROUND_W = ACC_W + 1 - `TQJ_TRIG_SHIFT;
  localparam FINE_W = ACC_W + 1 - `TQJ_FINE_SHIFT;

  localparam [ACC_W:0] PXY_ROUND = 1 << (`TQJ_TRIG_SHIFT - 1);
  localparam [ACC_W:0] FINE_ROUND = 1 << (`TQJ_FINE_SHIFT - 1);

  // ===========================================================================
  // Schedule
  // ===========================================================================
  // stages of tq_jm_met_lane and tq_jm_met_cordic
  localparam LANE_LAT = 5;
  localparam SUM_LAT = 2;
  localparam CORDIC_LAT = 21;
  localparam FLAG_LAT = LANE_LAT + SUM_LAT;

  // met_start comes with the lanes of beat 1, the last lanes follow on
  // beat 46
  localparam integer LAST_LANE = `TQJ_BEAT_LAST - 1;
  localparam T_CLOSE = `TQJ_T_MET_START + LAST_LANE + FLAG_LAT + 1;

  // The result is loaded half a frame before the os_rank cycle and held for
  // a frame. The CORDIC starts late from the held sums, so that its own
  // output needs no holding register.
  localparam T_RESULT = `TQJ_T_RANK - `TQJ_FRAME / 2;
  localparam integer WAIT = T_RESULT - T_CLOSE - CORDIC_LAT - 1;
  localparam COUNT_W = 6;

  localparam [COUNT_W-1:0] LANE_LAST = LAST_LANE[COUNT_W-1:0];
  localparam [COUNT_W-1:0] WAIT_START = WAIT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  // ===========================================================================
  // Lane window
  // ===========================================================================
  reg  [ COUNT_W-1:0] lane_count_reg;
  reg  [FLAG_LAT-1:0] first_pipe_reg;
  reg  [FLAG_LAT-1:0] last_pipe_reg;

  wire                lane_last;

  assign lane_last = (lane_count_reg == LANE_LAST);

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_count_reg <= {COUNT_W{1'b0}};
      first_pipe_reg <= {FLAG_LAT{1'b0}};
      last_pipe_reg  <= {FLAG_LAT{1'b0}};
    end else begin
      if (met_start) begin
        lane_count_reg <= COUNT_ONE;
      end else if (lane_last) begin
        lane_count_reg <= {COUNT_W{1'b0}};
      end else if (lane_count_reg != {COUNT_W{1'b0}}) begin
        lane_count_reg <= lane_count_reg + COUNT_ONE;
      end
      first_pipe_reg <= {first_pipe_reg[FLAG_LAT-2:0], met_start};
      last_pipe_reg  <= {last_pipe_reg[FLAG_LAT-2:0], lane_last & ~met_start};
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================
  wire [  NLANE*PT_W-1:0] lane_pt;
  wire [NLANE*TERM_W-1:0] lane_x;
  wire [NLANE*TERM_W-1:0] lane_y;

  genvar s;
  generate
    for (s = 0; s < NLANE; s = s + 1) begin : g_lane
      wire [LANE_W-1:0] lane;

      assign lane = met_lanes[s*LANE_W+:LANE_W];

      tq_jm_met_lane #(
          .TERM_W(TERM_W)
      ) u_lane (
          .clk   (clk),
          .take  (met_lane_valid & lane[`TQJ_LANE_USE]),
          .pt    (lane[`TQJ_LANE_PT]),
          .phi   (lane[`TQJ_LANE_PHI]),
          .pt_out(lane_pt[s*PT_W+:PT_W]),
          .term_x(lane_x[s*TERM_W+:TERM_W]),
          .term_y(lane_y[s*TERM_W+:TERM_W])
      );
    end
  endgenerate

  // ===========================================================================
  // S1, S2: lane sums
  // ===========================================================================
  reg signed  [PAIR_W-1:0] pair_x1_reg;
  reg signed  [PAIR_W-1:0] pair_y1_reg;
  reg signed  [TERM_W-1:0] third_x1_reg;
  reg signed  [TERM_W-1:0] third_y1_reg;
  reg         [  PT_W+1:0] et1_reg;

  reg signed  [ SUM_W-1:0] sum_x2_reg;
  reg signed  [ SUM_W-1:0] sum_y2_reg;
  reg         [  PT_W+1:0] et2_reg;

  wire signed [TERM_W-1:0] x0;
  wire signed [TERM_W-1:0] x1;
  wire signed [TERM_W-1:0] y0;
  wire signed [TERM_W-1:0] y1;

  assign x0 = lane_x[0+:TERM_W];
  assign x1 = lane_x[TERM_W+:TERM_W];
  assign y0 = lane_y[0+:TERM_W];
  assign y1 = lane_y[TERM_W+:TERM_W];

  always @(posedge clk) begin
    pair_x1_reg <= {x0[TERM_W-1], x0} + {x1[TERM_W-1], x1};
    pair_y1_reg <= {y0[TERM_W-1], y0} + {y1[TERM_W-1], y1};
    third_x1_reg <= lane_x[2*TERM_W+:TERM_W];
    third_y1_reg <= lane_y[2*TERM_W+:TERM_W];
    et1_reg      <= {2'b00, lane_pt[0+:PT_W]} + {2'b00, lane_pt[PT_W+:PT_W]}
                  + {2'b00, lane_pt[2*PT_W+:PT_W]};
  end

  always @(posedge clk) begin
    sum_x2_reg <= {pair_x1_reg[PAIR_W-1], pair_x1_reg}
                + {{(SUM_W - TERM_W) {third_x1_reg[TERM_W-1]}}, third_x1_reg};
    sum_y2_reg <= {pair_y1_reg[PAIR_W-1], pair_y1_reg}
                + {{(SUM_W - TERM_W) {third_y1_reg[TERM_W-1]}}, third_y1_reg};
    et2_reg <= et1_reg;
  end

  // ===========================================================================
  // Accumulators
  // ===========================================================================
  // The first lanes of the next event arrive two cycles after the close, so
  // the sums restart on their own flag and nothing is cleared in between.
  // The reset gives the sums a known value before the first event, so the
  // netlist leaves reset with no unknown state reaching the result.
  reg  [ACC_W-1:0] acc_x_reg;
  reg  [ACC_W-1:0] acc_y_reg;
  reg  [ ET_W-1:0] acc_et_reg;

  wire             acc_first;
  wire             acc_last;
  wire [ACC_W-1:0] step_x;
  wire [ACC_W-1:0] step_y;
  wire [ ET_W-1:0] step_et;

  assign acc_first = first_pipe_reg[FLAG_LAT-1];
  assign acc_last  = last_pipe_reg[FLAG_LAT-1];
  assign step_x    = {{(ACC_W - SUM_W) {sum_x2_reg[SUM_W-1]}}, sum_x2_reg};
  assign step_y    = {{(ACC_W - SUM_W) {sum_y2_reg[SUM_W-1]}}, sum_y2_reg};
  assign step_et   = {{(ET_W - PT_W - 2) {1'b0}}, et2_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_x_reg  <= {ACC_W{1'b0}};
      acc_y_reg  <= {ACC_W{1'b0}};
      acc_et_reg <= {ET_W{1'b0}};
    end else if (acc_first) begin
      acc_x_reg  <= step_x;
      acc_y_reg  <= step_y;
      acc_et_reg <= step_et;
    end else begin
      acc_x_reg  <= acc_x_reg + step_x;
      acc_y_reg  <= acc_y_reg + step_y;
      acc_et_reg <= acc_et_reg + step_et;
    end
  end

  // ===========================================================================
  // F1: rounding of the event sums
  // ===========================================================================
  reg                close_reg;
  reg  [ROUND_W-1:0] round_x_reg;
  reg  [ROUND_W-1:0] round_y_reg;
  reg  [ FINE_W-1:0] fine_x_reg;
  reg  [ FINE_W-1:0] fine_y_reg;
  reg  [SUMET_W-1:0] sumet_reg;
  reg                sumet_sat_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [    ACC_W:0] acc_x_wide;
  wire [    ACC_W:0] acc_y_wide;
  wire [    ACC_W:0] plus_x;
  wire [    ACC_W:0] plus_y;
  wire [    ACC_W:0] minus_x;
  wire [    ACC_W:0] minus_y;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               et_over;

  assign acc_x_wide = {acc_x_reg[ACC_W-1], acc_x_reg};
  assign acc_y_wide = {acc_y_reg[ACC_W-1], acc_y_reg};
  assign plus_x     = acc_x_wide + PXY_ROUND;
  assign plus_y     = acc_y_wide + PXY_ROUND;
  assign minus_x    = FINE_ROUND - acc_x_wide;
  assign minus_y    = FINE_ROUND - acc_y_wide;
  assign et_over    = |acc_et_reg[ET_W-1:SUMET_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      close_reg <= 1'b0;
    end else begin
      close_reg <= acc_last;
    end
  end

  always @(posedge clk) begin
    if (close_reg) begin
      round_x_reg   <= plus_x[ACC_W:`TQJ_TRIG_SHIFT];
      round_y_reg   <= plus_y[ACC_W:`TQJ_TRIG_SHIFT];
      fine_x_reg    <= minus_x[ACC_W:`TQJ_FINE_SHIFT];
      fine_y_reg    <= minus_y[ACC_W:`TQJ_FINE_SHIFT];
      sumet_reg     <= et_over ? {SUMET_W{1'b1}} : acc_et_reg[SUMET_W-1:0];
      sumet_sat_reg <= et_over;
    end
  end

  // ===========================================================================
  // Wait for the result slot
  // ===========================================================================
  reg  [COUNT_W-1:0] wait_reg;

  wire               go;

  assign go = (wait_reg == COUNT_ONE);

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_reg <= {COUNT_W{1'b0}};
    end else if (close_reg) begin
      wait_reg <= WAIT_START;
    end else if (wait_reg != {COUNT_W{1'b0}}) begin
      wait_reg <= wait_reg - COUNT_ONE;
    end
  end

  // ===========================================================================
  // F2: px and py saturation
  // ===========================================================================
  reg  [  PXY_W-1:0] px_reg;
  reg  [  PXY_W-1:0] py_reg;
  reg  [SUMET_W-1:0] sumet2_reg;
  reg                sat2_reg;

  wire               px_over;
  wire               py_over;

  // a value fits 16 bits when every bit above bit 15 equals bit 15
  assign px_over = (round_x_reg[ROUND_W-1:PXY_W-1] != {(ROUND_W - PXY_W + 1) {1'b0}})
                 && (round_x_reg[ROUND_W-1:PXY_W-1] != {(ROUND_W - PXY_W + 1) {1'b1}});
  assign py_over = (round_y_reg[ROUND_W-1:PXY_W-1] != {(ROUND_W - PXY_W + 1) {1'b0}})
                 && (round_y_reg[ROUND_W-1:PXY_W-1] != {(ROUND_W - PXY_W + 1) {1'b1}});

  always @(posedge clk) begin
    if (go) begin
      px_reg     <= px_over ? {round_x_reg[ROUND_W-1], {(PXY_W - 1) {~round_x_reg[ROUND_W-1]}}}
                            : round_x_reg[PXY_W-1:0];
      py_reg     <= py_over ? {round_y_reg[ROUND_W-1], {(PXY_W - 1) {~round_y_reg[ROUND_W-1]}}}
                            : round_y_reg[PXY_W-1:0];
      sumet2_reg <= sumet_reg;
      sat2_reg <= px_over | py_over | sumet_sat_reg;
    end
  end

  // ===========================================================================
  // Magnitude and angle
  // ===========================================================================
  wire             vector_valid;
  wire [MET_W-1:0] vector_magnitude;
  wire             vector_sat;
  wire [PHI_W-1:0] vector_angle;

  tq_jm_met_cordic #(
      .FINE_W(FINE_W)
  ) u_cordic (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (go),
      .fine_x       (fine_x_reg),
      .fine_y       (fine_y_reg),
      .valid        (vector_valid),
      .magnitude    (vector_magnitude),
      .magnitude_sat(vector_sat),
      .angle        (vector_angle)
  );

  // ===========================================================================
  // Result
  // ===========================================================================
  reg  [`TQJ_METR_W-1:0] result_reg;

  wire                   result_load;

  assign result_load = vector_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_reg <= {`TQJ_METR_W{1'b0}};
    end else if (result_load) begin
      result_reg[`TQJ_METR_PX]    <= px_reg;
      result_reg[`TQJ_METR_PY]    <= py_reg;
      result_reg[`TQJ_METR_MAG]   <= vector_magnitude;
      result_reg[`TQJ_METR_PHI]   <= vector_angle;
      result_reg[`TQJ_METR_SUMET] <= sumet2_reg;
      result_reg[`TQJ_METR_SAT]   <= sat2_reg | vector_sat;
    end
  end

  assign met_result = result_reg;

endmodule
