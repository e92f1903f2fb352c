// =============================================================================
// tq_jm_ingress_port.v : one candidate stream, frame check and decode
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_ingress_port (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_tvalid,
    input  wire [           63:0] s_tdata,
    input  wire                   s_tlast,
    input  wire                   s_tuser,
    input  wire                   check_hdr,
    input  wire                   check_cand,
    input  wire                   check_idle,
    input  wire                   last_beat,
    input  wire                   rank_keep,
    input  wire [ `TQJ_ETA_W-1:0] eta_max,
    output wire                   hdr_seen,
    output wire [           63:0] hdr_word,
    output wire                   proto_err,
    output wire [`TQJ_CAND_W-1:0] cand,
    output wire [`TQJ_LANE_W-1:0] lane
);

  // ===========================================================================
  // Stage 1
  // ===========================================================================
  reg        in_valid_reg;
  reg        in_last_reg;
  reg        in_user_reg;
  reg [63:0] in_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_tvalid;
    end
  end

  always @(posedge clk) begin
    in_last_reg <= s_tlast;
    in_user_reg <= s_tuser;
    in_data_reg <= s_tdata;
  end

  assign hdr_seen = in_valid_reg & in_user_reg;
  assign hdr_word = in_data_reg;

  // ===========================================================================
  // Frame checks
  // ===========================================================================
  wire cand_good;
  wire proto_next;
  reg  proto_err_reg;

  assign cand_good = in_valid_reg & ~in_user_reg & (in_last_reg == last_beat);
  assign proto_next = (check_hdr & hdr_seen & in_last_reg) |
      (check_cand & ~cand_good) | (check_idle & in_valid_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      proto_err_reg <= 1'b0;
    end else begin
      proto_err_reg <= proto_next;
    end
  end

  assign proto_err = proto_err_reg;

  // ===========================================================================
  // Candidate decode
  // ===========================================================================
  wire [  `TQJ_PT_W-1:0] pt;
  wire [ `TQJ_ETA_W-1:0] eta;
  wire [ `TQJ_PHI_W-1:0] phi;
  wire [   `TQJ_W_W-1:0] weight;
  wire [ `TQJ_ETA_W-1:0] eta_mag;
  wire                   use_flag;
  wire                   take;
  reg  [`TQJ_CAND_W-1:0] cand_next;
  reg  [`TQJ_CAND_W-1:0] cand_reg;

  assign pt       = in_data_reg[`TQJ_IN_PT];
  assign eta      = in_data_reg[`TQJ_IN_ETA];
  assign phi      = in_data_reg[`TQJ_IN_PHI];
  assign weight   = in_data_reg[`TQJ_IN_WEIGHT];

  // Read as unsigned, the negation of -2048 is 2048, the true magnitude.
  assign eta_mag  = eta[`TQJ_ETA_W-1] ? (~eta + 1'b1) : eta;
  assign use_flag = (|pt) & (|weight) & (eta_mag <= eta_max);
  assign take     = check_cand & cand_good & rank_keep;

  // faulty beats and dropped ranks leave a null record
  always @* begin
    cand_next = {`TQJ_CAND_W{1'b0}};
    if (take) begin
      cand_next[`TQJ_CAND_PT]  = pt;
      cand_next[`TQJ_CAND_ETA] = eta;
      cand_next[`TQJ_CAND_PHI] = phi;
      cand_next[`TQJ_CAND_USE] = use_flag;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cand_reg <= {`TQJ_CAND_W{1'b0}};
    end else begin
      cand_reg <= cand_next;
    end
  end

  assign cand = cand_reg;

  // ===========================================================================
  // Missing-energy lane
  // ===========================================================================
  reg [`TQJ_LANE_W-1:0] lane_word;

  always @* begin
    lane_word                = {`TQJ_LANE_W{1'b0}};
    lane_word[`TQJ_LANE_PT]  = cand_reg[`TQJ_CAND_PT];
    lane_word[`TQJ_LANE_PHI] = cand_reg[`TQJ_CAND_PHI];
    lane_word[`TQJ_LANE_USE] = cand_reg[`TQJ_CAND_USE];
  end

  assign lane = lane_word;

endmodule
