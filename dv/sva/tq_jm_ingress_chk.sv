// =============================================================================
// tq_jm_ingress_chk.sv : bound assertions for tq_jm_ingress
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_ingress_chk (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              s_pf0_tvalid,
    input logic [                      63:0] s_pf0_tdata,
    input logic                              s_pf0_tlast,
    input logic                              s_pf0_tuser,
    input logic                              s_pf1_tvalid,
    input logic [                      63:0] s_pf1_tdata,
    input logic                              s_pf1_tlast,
    input logic                              s_pf1_tuser,
    input logic                              s_pf2_tvalid,
    input logic [                      63:0] s_pf2_tdata,
    input logic                              s_pf2_tlast,
    input logic                              s_pf2_tuser,
    input logic                              ing_active,
    input logic [                       5:0] ing_beat,
    input logic [                       2:0] ing_hdr_seen,
    input logic [                     191:0] ing_hdr_word,
    input logic [                       2:0] ing_proto_err,
    input logic [`TQJ_NCAND*`TQJ_CAND_W-1:0] fill_bank,
    input logic                              met_lane_valid,
    input logic [         3*`TQJ_LANE_W-1:0] met_lanes,
    input logic [         3*`TQJ_CAND_W-1:0] cand
);

  // verilog_format: off
  localparam int NRANK  = `TQJ_NRANK;
  localparam int CAND_W = `TQJ_CAND_W;
  localparam int LANE_W = `TQJ_LANE_W;
  localparam int LAST   = `TQJ_BEAT_LAST;

  function automatic logic cand_beat(logic [5:0] beat);
    return int'(beat) >= 1 && int'(beat) <= LAST && (int'(beat) - 1) % 8 < 6;
  endfunction

  // eta is not carried to tq_jm_met
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LANE_W-1:0] lane_of(logic [CAND_W-1:0] rec);
    lane_of = '0;
    lane_of[`TQJ_LANE_PT]  = rec[`TQJ_CAND_PT];
    lane_of[`TQJ_LANE_PHI] = rec[`TQJ_CAND_PHI];
    lane_of[`TQJ_LANE_USE] = rec[`TQJ_CAND_USE];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Flops start random in simulation, so nothing is checked until the
  // history below has been filled after the first reset.  The history is
  // kept in plain registers because $past under disable iff is not updated
  // while the property is disabled.
  logic [2:0] armed_reg;
  initial armed_reg = '0;
  always @(posedge clk) begin
    if (!rst_n) armed_reg <= 3'b001;
    else if (armed_reg != 0) armed_reg <= {armed_reg[1:0], 1'b1};
  end
  wire armed = armed_reg[2];

  // decode of the previous two cycles
  logic       rst_n1_reg;
  logic       cand1_reg;
  logic       active1_reg;
  logic [5:0] beat1_reg;
  logic [5:0] beat2_reg;
  logic       go2_reg;
  logic [3*CAND_W-1:0] cand1_data_reg;

  always_ff @(posedge clk) begin
    rst_n1_reg     <= rst_n;
    cand1_reg      <= ing_active && cand_beat(ing_beat);
    active1_reg    <= ing_active;
    beat1_reg      <= ing_beat;
    beat2_reg      <= beat1_reg;
    go2_reg        <= rst_n1_reg && active1_reg;
    cand1_data_reg <= cand;
  end

  // ===========================================================================
  // Stage 1 and frame checks, from the port values
  // ===========================================================================
  logic [  2:0] tvalid;
  logic [  2:0] tlast;
  logic [  2:0] tuser;
  logic [191:0] tdata;

  assign tvalid = {s_pf2_tvalid, s_pf1_tvalid, s_pf0_tvalid};
  assign tlast  = {s_pf2_tlast, s_pf1_tlast, s_pf0_tlast};
  assign tuser  = {s_pf2_tuser, s_pf1_tuser, s_pf0_tuser};
  assign tdata  = {s_pf2_tdata, s_pf1_tdata, s_pf0_tdata};

  for (genvar s = 0; s < 3; s++) begin : g_stream
    logic        valid1_reg;
    logic        last1_reg;
    logic        user1_reg;
    logic [63:0] data1_reg;
    logic        error_reg;
    logic        good;
    logic        error;

    assign good  = valid1_reg && !user1_reg && (last1_reg == (int'(ing_beat) == LAST));
    assign error = ing_active && (
        (ing_beat == 0 && valid1_reg && user1_reg && last1_reg) ||
        (cand_beat(ing_beat) && !good) ||
        (ing_beat != 0 && !cand_beat(ing_beat) && valid1_reg));

    always_ff @(posedge clk) begin
      valid1_reg <= rst_n && tvalid[s];
      last1_reg  <= tlast[s];
      user1_reg  <= tuser[s];
      data1_reg  <= tdata[s*64+:64];
      error_reg  <= rst_n && error;
    end

    a_hdr_seen :
    assert property (@(posedge clk) disable iff (!armed)
        ing_hdr_seen[s] == (valid1_reg && user1_reg));

    a_hdr_word :
    assert property (@(posedge clk) disable iff (!armed)
        ing_hdr_seen[s] |-> ing_hdr_word[s*64+:64] == data1_reg);

    a_proto_err :
    assert property (@(posedge clk) disable iff (!armed)
        ing_proto_err[s] == error_reg);

    a_proto_only_active :
    assert property (@(posedge clk) disable iff (!armed)
        ing_proto_err[s] |-> active1_reg && rst_n1_reg);
  end

  // ===========================================================================
  // Lanes to tq_jm_met
  // ===========================================================================
  a_lane_valid :
  assert property (@(posedge clk) disable iff (!armed)
      met_lane_valid == (rst_n1_reg && cand1_reg));

  a_lane_null_when_idle :
  assert property (@(posedge clk) disable iff (!armed)
      !met_lane_valid |-> met_lanes == 0 && cand == 0);

  for (genvar s = 0; s < 3; s++) begin : g_lane
    a_lane_fields :
    assert property (@(posedge clk) disable iff (!armed)
        met_lanes[s*LANE_W+:LANE_W] == lane_of(cand[s*CAND_W+:CAND_W]));
  end

  // ===========================================================================
  // Fill bank writes, only on the slot's own beat of an active frame
  // ===========================================================================
  for (genvar r = 0; r < `TQJ_NREG; r++) begin : g_region
    for (genvar k = 0; k < NRANK; k++) begin : g_rank
      localparam int SLOT = NRANK * r + k;
      localparam int BEAT = 8 * r + 1 + k / 3;
      localparam int LANE = k % 3;
      logic [CAND_W-1:0] slot;
      logic [CAND_W-1:0] slot1_reg;
      logic              own;

      assign slot = fill_bank[SLOT*CAND_W+:CAND_W];
      assign own  = go2_reg && int'(beat2_reg) == BEAT;

      always_ff @(posedge clk) slot1_reg <= slot;

      a_write_on_own_beat :
      assert property (@(posedge clk) disable iff (!armed)
          slot != slot1_reg |-> own);

      a_write_value :
      assert property (@(posedge clk) disable iff (!armed)
          own |-> slot == cand1_data_reg[LANE*CAND_W+:CAND_W]);
    end
  end
  // verilog_format: on

endmodule

bind tq_jm_ingress tq_jm_ingress_chk u_chk (.*);
