// =============================================================================
// m12_fv.sv : routed counts of tq_ingress never read from reset
// =============================================================================
`include "tq_defs.vh"

// Every input is free on every cycle, rst_n included.
module m12_fv (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 s_trk0_tvalid,
    input logic [         63:0] s_trk0_tdata,
    input logic                 s_trk0_tlast,
    input logic                 s_trk0_tuser,
    input logic                 s_trk1_tvalid,
    input logic [         63:0] s_trk1_tdata,
    input logic                 s_trk1_tlast,
    input logic                 s_trk1_tuser,
    input logic                 s_trk2_tvalid,
    input logic [         63:0] s_trk2_tdata,
    input logic                 s_trk2_tlast,
    input logic                 s_trk2_tuser,
    input logic                 s_had0_tvalid,
    input logic [         63:0] s_had0_tdata,
    input logic                 s_had0_tlast,
    input logic                 s_had0_tuser,
    input logic                 s_had1_tvalid,
    input logic [         63:0] s_had1_tdata,
    input logic                 s_had1_tlast,
    input logic                 s_had1_tuser,
    input logic                 s_em0_tvalid,
    input logic [         63:0] s_em0_tdata,
    input logic                 s_em0_tlast,
    input logic                 s_em0_tuser,
    input logic                 s_em1_tvalid,
    input logic [         63:0] s_em1_tdata,
    input logic                 s_em1_tlast,
    input logic                 s_em1_tuser,
    input logic                 s_mu_tvalid,
    input logic [         63:0] s_mu_tdata,
    input logic                 s_mu_tlast,
    input logic                 s_mu_tuser,
    input logic [`TQ_CFG_W-1:0] cfg_bank0,
    input logic [`TQ_CFG_W-1:0] cfg_bank1,
    input logic                 ing_run,
    input logic                 ing_hdr,
    input logic [`TQ_TAG_W-1:0] ing_tag,
    input logic [ `TQ_BX_W-1:0] ing_bx_exp,
    input logic                 ing_orbit_exp
);

  // ===========================================================================
  // Design under proof
  // ===========================================================================
  logic [                       `TQ_NPORT-1:0] hdr_valid;
  logic [                       `TQ_NPORT-1:0] hdr_orbit;
  logic [              `TQ_NPORT*`TQ_BX_W-1:0] hdr_bx;
  logic                                        lane_sof;
  logic [                       `TQ_TAG_W-1:0] lane_tag;
  logic [`TQ_NREG*`TQ_NTRK_LINK*`TQ_TRK_W-1:0] lane_trk;
  logic [          `TQ_NREG*`TQ_NTRK_LINK-1:0] lane_trk_valid;
  logic [ `TQ_NREG*`TQ_NHAD_LINK*`TQ_CL_W-1:0] lane_had;
  logic [          `TQ_NREG*`TQ_NHAD_LINK-1:0] lane_had_valid;
  logic [  `TQ_NREG*`TQ_NEM_LINK*`TQ_CL_W-1:0] lane_em;
  logic [           `TQ_NREG*`TQ_NEM_LINK-1:0] lane_em_valid;
  logic [  `TQ_NREG*`TQ_NMU_LINK*`TQ_CL_W-1:0] lane_mu;
  logic [           `TQ_NREG*`TQ_NMU_LINK-1:0] lane_mu_valid;
  logic                                        ing_evt_valid;
  logic [                       `TQ_TAG_W-1:0] ing_evt_tag;
  logic                                        ing_evt_link_err;
  logic [                      `TQ_DROP_W-1:0] ing_evt_drop_trk;
  logic [                      `TQ_DROP_W-1:0] ing_evt_drop_had;
  logic [                      `TQ_DROP_W-1:0] ing_evt_drop_em;
  logic [                      `TQ_DROP_W-1:0] ing_evt_drop_mu;
  logic [                       `TQ_NPORT-1:0] ing_stat_align_err;
  logic [                       `TQ_NPORT-1:0] ing_stat_proto_err;
  logic [                       `TQ_OOS_W-1:0] ing_stat_oos;

  tq_ingress dut (
      .clk               (clk),
      .rst_n             (rst_n),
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

  // ===========================================================================
  // Reset value in use
  // ===========================================================================
  // Set by every reset cycle, which loads the routed counts with their reset
  // value, and cleared by the restart that stage2_sof_reg makes on a cycle
  // out of reset, which loads them from the lane valids alone. The counts
  // are read only into the event drops, on lane_eof_reg. Before the first
  // reset the product and the mutant hold the same state, so the flag starts
  // clear.
  logic reset_value_reg = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_value_reg <= 1'b1;
    end else if (dut.stage2_sof_reg) begin
      reset_value_reg <= 1'b0;
    end
  end

  always_comb begin
    if (dut.lane_eof_reg) assert (!reset_value_reg);
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  logic reset_seen_reg = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen_reg <= reset_seen_reg | ~rst_n;
  end

  always_comb begin
    cover (dut.lane_eof_reg && reset_seen_reg);
  end

endmodule
