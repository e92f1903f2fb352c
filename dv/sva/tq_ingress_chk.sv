// =============================================================================
// tq_ingress_chk.sv : bound assertions for tq_ingress
// =============================================================================
`include "tq_defs.vh"

module tq_ingress_chk (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        ing_run,
    input logic                                        ing_hdr,
    input logic                                        lane_sof,
    // only the pT fields of the lane records are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [`TQ_NREG*`TQ_NTRK_LINK*`TQ_TRK_W-1:0] lane_trk,
    input logic [          `TQ_NREG*`TQ_NTRK_LINK-1:0] lane_trk_valid,
    input logic [ `TQ_NREG*`TQ_NHAD_LINK*`TQ_CL_W-1:0] lane_had,
    input logic [          `TQ_NREG*`TQ_NHAD_LINK-1:0] lane_had_valid,
    input logic [  `TQ_NREG*`TQ_NEM_LINK*`TQ_CL_W-1:0] lane_em,
    input logic [           `TQ_NREG*`TQ_NEM_LINK-1:0] lane_em_valid,
    input logic [  `TQ_NREG*`TQ_NMU_LINK*`TQ_CL_W-1:0] lane_mu,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [           `TQ_NREG*`TQ_NMU_LINK-1:0] lane_mu_valid,
    input logic                                        ing_evt_valid,
    input logic [                                 3:0] ing_stat_oos
);

  // Flops start random in simulation, so nothing is checked before the first
  // reset has been applied.
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;
  wire off = !rst_n || !armed;

  // ===========================================================================
  // Frame control
  // ===========================================================================
  a_hdr_while_running :
  assert property (@(posedge clk) disable iff (off) ing_hdr |-> ing_run);

  logic [5:0] since_sof;
  logic       sof_seen;

  always_ff @(posedge clk) begin
    if (off || !ing_run) begin
      sof_seen  <= 1'b0;
      since_sof <= '0;
    end else if (lane_sof) begin
      sof_seen  <= 1'b1;
      since_sof <= '0;
    end else if (sof_seen) begin
      since_sof <= since_sof + 6'd1;
    end
  end

  a_sof_period :
  assert property (@(posedge clk) disable iff (off || !ing_run)
      sof_seen && since_sof == `TQ_FRAME - 1 |-> lane_sof);

  a_sof_not_early :
  assert property (@(posedge clk) disable iff (off || !ing_run)
      sof_seen && since_sof != `TQ_FRAME - 1 |-> !lane_sof);

  a_evt_after_sof :
  assert property (@(posedge clk) disable iff (off || !ing_run)
      lane_sof |-> ##(`TQ_T_ING_EVT - 3) ing_evt_valid);

  a_evt_only_after_sof :
  assert property (@(posedge clk) disable iff (off || !ing_run)
      ing_evt_valid |-> sof_seen && since_sof == `TQ_FRAME - 1);

  a_sof_lanes_empty :
  assert property (@(posedge clk) disable iff (off)
      lane_sof |-> !(|lane_trk_valid) && !(|lane_had_valid) && !(|lane_em_valid)
                   && !(|lane_mu_valid));

  a_oos_range :
  assert property (@(posedge clk) disable iff (off) ing_stat_oos <= `TQ_NPORT);

  // ===========================================================================
  // Lanes packed and sorted
  // ===========================================================================
  for (genvar r = 0; r < `TQ_NREG; r++) begin : g_region
    for (genvar k = 0; k + 1 < `TQ_NTRK_LINK; k++) begin : g_trk
      localparam int L = r * `TQ_NTRK_LINK + k;
      a_trk_packed :
      assert property (@(posedge clk) disable iff (off) lane_trk_valid[L+1] |-> lane_trk_valid[L]);
      a_trk_sorted :
      assert property (@(posedge clk) disable iff (off)
          lane_trk_valid[L+1] |->
          lane_trk[L*`TQ_TRK_W+:`TQ_PT_W] >= lane_trk[(L+1)*`TQ_TRK_W+:`TQ_PT_W]);
    end
    for (genvar k = 0; k + 1 < `TQ_NHAD_LINK; k++) begin : g_had
      localparam int L = r * `TQ_NHAD_LINK + k;
      a_had_packed :
      assert property (@(posedge clk) disable iff (off) lane_had_valid[L+1] |-> lane_had_valid[L]);
      a_had_sorted :
      assert property (@(posedge clk) disable iff (off)
          lane_had_valid[L+1] |->
          lane_had[L*`TQ_CL_W+:`TQ_PT_W] >= lane_had[(L+1)*`TQ_CL_W+:`TQ_PT_W]);
    end
    for (genvar k = 0; k + 1 < `TQ_NEM_LINK; k++) begin : g_em
      localparam int L = r * `TQ_NEM_LINK + k;
      a_em_packed :
      assert property (@(posedge clk) disable iff (off) lane_em_valid[L+1] |-> lane_em_valid[L]);
      a_em_sorted :
      assert property (@(posedge clk) disable iff (off)
          lane_em_valid[L+1] |->
          lane_em[L*`TQ_CL_W+:`TQ_PT_W] >= lane_em[(L+1)*`TQ_CL_W+:`TQ_PT_W]);
    end
  end

endmodule

bind tq_ingress tq_ingress_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ing_run       (ing_run),
    .ing_hdr       (ing_hdr),
    .lane_sof      (lane_sof),
    .lane_trk      (lane_trk),
    .lane_trk_valid(lane_trk_valid),
    .lane_had      (lane_had),
    .lane_had_valid(lane_had_valid),
    .lane_em       (lane_em),
    .lane_em_valid (lane_em_valid),
    .lane_mu       (lane_mu),
    .lane_mu_valid (lane_mu_valid),
    .ing_evt_valid (ing_evt_valid),
    .ing_stat_oos  (ing_stat_oos)
);
