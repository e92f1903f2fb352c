// =============================================================================
// tq_link_elec.v : first track per EM cluster and electron test
// =============================================================================
`include "tq_defs.vh"

module tq_link_elec #(
    parameter CL_IDX_W = 4
) (
    input  wire                           clk,
    input  wire [           `TQ_NTRK-1:0] em_link_valid,
    input  wire [  `TQ_NTRK*CL_IDX_W-1:0] em_link_idx,
    input  wire [           `TQ_NTRK-1:0] muon_trk,
    input  wire [      `TQ_TRK_BUS_W-1:0] trk,
    input  wire [       `TQ_EM_BUS_W-1:0] em,
    input  wire [`TQ_NTRK*`TQ_RES_EW-1:0] trk_res,
    output reg  [           `TQ_NTRK-1:0] first_reg,
    output reg  [  `TQ_NTRK*`TQ_PT_W-1:0] em_pt_reg,
    output reg  [           `TQ_NTRK-1:0] elec_reg
);

  localparam SLOTS = 1 << CL_IDX_W;

  // ---------------------------------------------------------------------------
  // EM cluster pT, padded
  // ---------------------------------------------------------------------------
  wire [SLOTS*`TQ_PT_W-1:0] em_pt;

  genvar e;
  genvar t;
  generate
    for (e = 0; e < SLOTS; e = e + 1) begin : g_em
      if (e < `TQ_NEM) begin : g_real
        // only some fields of the record are read here
        /* verilator lint_off UNUSEDSIGNAL */
        wire [`TQ_CL_W-1:0] rec = em[e*`TQ_CL_W+:`TQ_CL_W];
        /* verilator lint_on UNUSEDSIGNAL */
        assign em_pt[e*`TQ_PT_W+:`TQ_PT_W] = rec[`TQ_CL_PT];
      end else begin : g_none
        assign em_pt[e*`TQ_PT_W+:`TQ_PT_W] = {`TQ_PT_W{1'b0}};
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Lowest-index member of each S(e)
  // ---------------------------------------------------------------------------
  wire [        `TQ_NTRK-1:0] member = em_link_valid & ~muon_trk;
  wire [`TQ_NEM*`TQ_NTRK-1:0] lowest;

  generate
    for (e = 0; e < `TQ_NEM; e = e + 1) begin : g_set
      wire [`TQ_NTRK-1:0] in_set;
      for (t = 0; t < `TQ_NTRK; t = t + 1) begin : g_trk
        assign in_set[t] = member[t] & (em_link_idx[t*CL_IDX_W+:CL_IDX_W] == e);
      end
      assign lowest[e*`TQ_NTRK+:`TQ_NTRK] = in_set & (~in_set + 1'b1);
    end
  endgenerate

  integer k;
  reg [`TQ_NTRK-1:0] first;

  always @(*) begin
    first = {`TQ_NTRK{1'b0}};
    for (k = 0; k < `TQ_NEM; k = k + 1) begin
      first = first | lowest[k*`TQ_NTRK+:`TQ_NTRK];
    end
  end

  // ---------------------------------------------------------------------------
  // Electron test
  // ---------------------------------------------------------------------------
  generate
    for (t = 0; t < `TQ_NTRK; t = t + 1) begin : g_test
      // only some fields of the record are read here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ `TQ_TRK_W-1:0] rec = trk[t*`TQ_TRK_W+:`TQ_TRK_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [  CL_IDX_W-1:0] idx = em_link_idx[t*CL_IDX_W+:CL_IDX_W];
      wire [  `TQ_PT_W-1:0] cl_pt = em_pt_reg[t*`TQ_PT_W+:`TQ_PT_W];
      wire [    `TQ_PT_W:0] diff_ct = {1'b0, cl_pt} - {1'b0, rec[`TQ_TRK_PT]};
      wire [  `TQ_PT_W-1:0] diff_tc = rec[`TQ_TRK_PT] - cl_pt;
      wire [  `TQ_PT_W-1:0] mag = diff_ct[`TQ_PT_W] ? diff_tc : diff_ct[`TQ_PT_W-1:0];
      wire [`TQ_RES_EW-1:0] res = trk_res[t*`TQ_RES_EW+:`TQ_RES_EW];

      always @(posedge clk) begin
        first_reg[t] <= first[t];
        em_pt_reg[t*`TQ_PT_W+:`TQ_PT_W] <= em_pt[idx*`TQ_PT_W+:`TQ_PT_W];
        elec_reg[t] <= first_reg[t] & (mag <= {{(`TQ_PT_W - `TQ_RES_EW) {1'b0}}, res});
      end
    end
  endgenerate

endmodule
