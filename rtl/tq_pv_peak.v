// =============================================================================
// tq_pv_peak.v : peak window search and vertex word
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pv_peak (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [`TQV_NBIN*`TQV_HIST_W-1:0] search,
    input  wire                             start,
    // the event number is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           `TQV_TAG_W-1:0] start_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    // only W and PEAK_MIN are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           `TQV_CFG_W-1:0] cfg_bank0,
    input  wire [           `TQV_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                             m_vtx_tvalid,
    output wire [                     63:0] m_vtx_tdata,
    output wire                             m_vtx_tlast,
    output wire                             stat_no_vtx,
    output wire                             stat_vtx_sent
);

  // ===========================================================================
  // Widths and stages
  // ===========================================================================
  localparam BIN_SHIFT = `TQV_BIN_SHIFT;
  localparam BIN_W = `TQV_BIN_W;
  localparam HIST_W = `TQV_HIST_W;
  localparam WSUM_W = `TQV_WSUM_W;
  localparam NSUM_W = `TQV_NSUM_W;
  localparam Q_W = `TQV_Q_W;
  localparam WIN_W = `TQV_WIN_W;
  localparam SUM_W = `TQV_SUM_W;
  localparam Z0_W = `TQV_Z0_W;
  localparam BX_W = `TQV_BX_W;
  localparam WORD_W = 64;

  // stage k holds the event k cycles after start
  localparam ST_PAIR = 1;
  localparam ST_PEAK = 2 + `TQV_TREE_CYC;
  localparam ST_FETCH = ST_PEAK + 1;
  localparam ST_NUM = ST_FETCH + 1;
  localparam ST_QUOT = ST_NUM + `TQV_Q_CYC;
  localparam LAST = `TQV_PEAK_DEPTH - 1;
  localparam HOLD = `TQV_Q_CYC + 1;
  localparam HOLD_W = 1 + SUM_W + Z0_W;

  // 2^s p - 512 + 2^(s-1) taken modulo 2^10
  localparam [Z0_W-1:0] Z0_OFFSET = (1 << (Z0_W - 1)) + (1 << (BIN_SHIFT - 1));

  function [1:0] win_span;
    input [WIN_W-1:0] win;
    begin
      case (win)
        3'd1:    win_span = 2'd0;
        3'd2:    win_span = 2'd1;
        3'd3:    win_span = 2'd2;
        default: win_span = 2'd3;
      endcase
    end
  endfunction

  // ===========================================================================
  // Event stages
  // ===========================================================================
  // bit k - 1 belongs to stage k
  reg [     LAST-1:0] stage_valid_reg;
  reg [ ST_FETCH-1:0] stage_epoch_reg;
  reg [LAST*BX_W-1:0] stage_bx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {LAST{1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[LAST-2:0], start};
    end
  end

  always @(posedge clk) begin
    stage_epoch_reg <= {stage_epoch_reg[ST_FETCH-2:0], start_tag[`TQV_TAG_EPOCH]};
    stage_bx_reg    <= {stage_bx_reg[(LAST-1)*BX_W-1:0], start_tag[`TQV_TAG_BX]};
  end

  // configuration of each stage's own event
  wire [WIN_W-1:0] pair_win;
  wire [WIN_W-1:0] peak_win;
  wire [SUM_W-1:0] fetch_peak_min;

  assign pair_win = stage_epoch_reg[ST_PAIR-1] ? cfg_bank1[`TQV_CFG_WIN] : cfg_bank0[`TQV_CFG_WIN];
  assign peak_win = stage_epoch_reg[ST_PEAK-1] ? cfg_bank1[`TQV_CFG_WIN] : cfg_bank0[`TQV_CFG_WIN];
  assign fetch_peak_min = stage_epoch_reg[ST_FETCH-1] ? cfg_bank1[`TQV_CFG_PEAK_MIN] :
      cfg_bank0[`TQV_CFG_PEAK_MIN];

  // ===========================================================================
  // Window sums and maximum tree
  // ===========================================================================
  wire [`TQV_NBIN*WSUM_W-1:0] window_sums;
  wire [          WSUM_W-1:0] peak_sum;
  wire [           BIN_W-1:0] peak_bin;

  tq_pv_peak_sum u_sum (
      .clk   (clk),
      .search(search),
      .span  (win_span(pair_win)),
      .sums  (window_sums)
  );

  tq_pv_peak_max u_max (
      .clk     (clk),
      .sums    (window_sums),
      .best_sum(peak_sum),
      .best_bin(peak_bin)
  );

  // ===========================================================================
  // Peak bins
  // ===========================================================================
  wire [3*HIST_W-1:0] fetch_bins;
  reg  [  WSUM_W-1:0] fetch_sum_reg;
  reg  [   BIN_W-1:0] fetch_bin_reg;

  tq_pv_peak_fetch u_fetch (
      .clk      (clk),
      .upper    (search[`TQV_NBIN*HIST_W-1:HIST_W]),
      .bin      (peak_bin),
      .span     (win_span(peak_win)),
      .peak_bins(fetch_bins)
  );

  always @(posedge clk) begin
    fetch_sum_reg <= peak_sum;
    fetch_bin_reg <= peak_bin;
  end

  // ===========================================================================
  // Weighted offset N
  // ===========================================================================
  // N = H[p+1] + 2 H[p+2] + 3 H[p+3] = (H[p+1] + H[p+3]) + 2 (H[p+2] + H[p+3])
  wire [HIST_W-1:0] bin_one;
  wire [HIST_W-1:0] bin_two;
  wire [HIST_W-1:0] bin_three;
  wire [NSUM_W-1:0] outer_sum;
  wire [NSUM_W-1:0] inner_sum;
  reg  [NSUM_W-1:0] num_reg;
  reg  [WSUM_W-1:0] num_sum_reg;

  assign bin_one = fetch_bins[0+:HIST_W];
  assign bin_two = fetch_bins[HIST_W+:HIST_W];
  assign bin_three = fetch_bins[2*HIST_W+:HIST_W];
  assign outer_sum = {{(NSUM_W - HIST_W) {1'b0}}, bin_one} + {{(NSUM_W - HIST_W) {1'b0}}, bin_three};
  assign inner_sum = {{(NSUM_W - HIST_W) {1'b0}}, bin_two} + {{(NSUM_W - HIST_W) {1'b0}}, bin_three};

  always @(posedge clk) begin
    num_reg     <= outer_sum + (inner_sum << 1);
    num_sum_reg <= fetch_sum_reg;
  end

  // ===========================================================================
  // Word fields ahead of the quotient
  // ===========================================================================
  wire                   fetch_keep;
  wire [      SUM_W-1:0] fetch_sum_sat;
  wire [       Z0_W-1:0] fetch_z0_base;
  reg  [HOLD*HOLD_W-1:0] hold_reg;

  assign fetch_keep = (fetch_sum_reg != {WSUM_W{1'b0}}) &&
      (fetch_sum_reg >= {{(WSUM_W - SUM_W) {1'b0}}, fetch_peak_min});
  assign fetch_sum_sat = (fetch_sum_reg[WSUM_W-1:SUM_W] != {(WSUM_W - SUM_W) {1'b0}}) ?
      {SUM_W{1'b1}} : fetch_sum_reg[SUM_W-1:0];
  assign fetch_z0_base = {fetch_bin_reg, {BIN_SHIFT{1'b0}}} + Z0_OFFSET;

  always @(posedge clk) begin
    hold_reg <= {hold_reg[(HOLD-1)*HOLD_W-1:0], fetch_keep, fetch_sum_sat, fetch_z0_base};
  end

  // ===========================================================================
  // Quotient
  // ===========================================================================
  wire [Q_W-1:0] quotient;

  tq_pv_peak_div u_div (
      .clk     (clk),
      .num     (num_reg),
      .divisor (num_sum_reg),
      .quotient(quotient)
  );

  // ===========================================================================
  // Vertex word
  // ===========================================================================
  wire [HOLD_W-1:0] quot_hold;
  wire              quot_valid;
  wire              quot_keep;
  wire [  Z0_W-1:0] quot_z0;
  reg  [WORD_W-1:0] word;
  reg               vtx_valid_reg;
  reg  [WORD_W-1:0] vtx_data_reg;
  reg               none_reg;
  reg               stat_no_vtx_reg;
  reg               stat_vtx_sent_reg;

  assign quot_hold  = hold_reg[(HOLD-1)*HOLD_W+:HOLD_W];
  assign quot_valid = stage_valid_reg[ST_QUOT-1];
  assign quot_keep  = quot_hold[HOLD_W-1];
  assign quot_z0    = quot_hold[Z0_W-1:0] + {{(Z0_W - Q_W) {1'b0}}, quotient};

  always @(*) begin
    word               = {WORD_W{1'b0}};
    word[`TQV_VTX_BX]  = stage_bx_reg[(ST_QUOT-1)*BX_W+:BX_W];
    word[`TQV_VTX_Z0]  = quot_z0;
    word[`TQV_VTX_SUM] = quot_hold[Z0_W+:SUM_W];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      vtx_valid_reg     <= 1'b0;
      vtx_data_reg      <= {WORD_W{1'b0}};
      none_reg          <= 1'b0;
      stat_no_vtx_reg   <= 1'b0;
      stat_vtx_sent_reg <= 1'b0;
    end else begin
      vtx_valid_reg     <= quot_valid & quot_keep;
      vtx_data_reg      <= (quot_valid & quot_keep) ? word : {WORD_W{1'b0}};
      none_reg          <= quot_valid & ~quot_keep;
      stat_no_vtx_reg   <= none_reg;
      stat_vtx_sent_reg <= vtx_valid_reg;
    end
  end

  assign m_vtx_tvalid  = vtx_valid_reg;
  assign m_vtx_tdata   = vtx_data_reg;
  assign m_vtx_tlast   = vtx_valid_reg;
  assign stat_no_vtx   = stat_no_vtx_reg;
  assign stat_vtx_sent = stat_vtx_sent_reg;

endmodule
