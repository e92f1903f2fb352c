// =============================================================================
// m45_fv.sv : missing-energy result loaded before every os_rank
// =============================================================================
`include "tq_jm_defs.vh"

// tq_jm_ctrl drives tq_jm_met as in tq_jetmet, and every other input is free
// on every cycle.
module m45_fv (
    input logic clk,
    input logic aresetn,
    input logic presetn,

    // APB
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [            11:0] paddr,
    input logic [            31:0] pwdata,
    input logic [             3:0] pstrb,
    input logic [`TQJ_PPROT_W-1:0] pprot,

    // ingress and output stage
    input logic [            `TQJ_NSTREAM-1:0] ing_hdr_seen,
    input logic [         `TQJ_NSTREAM*64-1:0] ing_hdr_word,
    input logic [            `TQJ_NSTREAM-1:0] ing_proto_err,
    input logic                                met_lane_valid,
    input logic [`TQJ_NSTREAM*`TQJ_LANE_W-1:0] met_lanes,
    input logic                                os_stat_jet_trunc,
    input logic                                os_stat_jet_sat,
    input logic                                os_stat_met_sat
);

  // ===========================================================================
  // Design under proof
  // ===========================================================================
  logic [            31:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    dp_rst_n;
  logic                    ing_active;
  logic [             5:0] ing_beat;
  logic                    epoch;
  logic [  `TQJ_CFG_W-1:0] cfg_bank0;
  logic [  `TQJ_CFG_W-1:0] cfg_bank1;
  logic                    met_start;
  logic                    cone_load;
  logic                    cone_load_sel;
  logic [  `TQJ_TAG_W-1:0] cone_load_tag;
  logic                    os_rank;
  logic                    os_rank_sel;
  logic [`TQJ_HINFO_W-1:0] os_hinfo;
  logic [ `TQJ_METR_W-1:0] met_result;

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

  tq_jm_met u_met (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .met_start     (met_start),
      .met_lane_valid(met_lane_valid),
      .met_lanes     (met_lanes),
      .met_result    (met_result)
  );

  // ===========================================================================
  // Reset value in use
  // ===========================================================================
  // Set by every datapath reset cycle, which loads result_reg with its reset
  // value, and cleared by the next result load. tq_jm_outsort reads
  // met_result only on os_rank. Before the first reset the product and the
  // mutant hold the same state, so the flag starts clear.
  logic reset_value_reg = 1'b0;

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      reset_value_reg <= 1'b1;
    end else if (u_met.result_load) begin
      reset_value_reg <= 1'b0;
    end
  end

  always_comb begin
    if (os_rank) assert (!reset_value_reg);
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  logic reset_seen_reg = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen_reg <= reset_seen_reg | ~dp_rst_n;
  end

  always_comb begin
    cover (os_rank && reset_seen_reg);
  end

endmodule
