// =============================================================================
// tq_link_muon.v : closest track per muon
// =============================================================================
`include "tq_defs.vh"

module tq_link_muon (
    input  wire                     clk,
    input  wire [`TQ_TRK_BUS_W-1:0] trk,
    input  wire [     `TQ_NTRK-1:0] trk_valid,
    input  wire [ `TQ_MU_BUS_W-1:0] mu,
    input  wire [      `TQ_NMU-1:0] mu_valid,
    input  wire [    `TQ_DR2_W-2:0] cone_sq,
    output reg  [     `TQ_NTRK-1:0] muon_trk_reg
);

  localparam IDX_W = 5;
  localparam ENT_W = 1 + IDX_W + `TQ_DR2_W;
  localparam N0 = `TQ_NTRK;
  localparam N1 = (N0 + 1) / 2;
  localparam N2 = (N1 + 1) / 2;
  localparam N3 = (N2 + 1) / 2;
  localparam N4 = (N3 + 1) / 2;

  // Entry is {hit, index, dr2}; the lower half of a pair holds the lower
  // track indices, so it wins a tie.
  function automatic [ENT_W-1:0] pick;
    input [ENT_W-1:0] lo;
    input [ENT_W-1:0] hi;
    begin
      if (hi[ENT_W-1] && (!lo[ENT_W-1] || (hi[`TQ_DR2_W-1:0] < lo[`TQ_DR2_W-1:0]))) begin
        pick = hi;
      end else begin
        pick = lo;
      end
    end
  endfunction

  reg  [    `TQ_DR2_W-2:0] cone_d_reg;
  wire [`TQ_NMU*ENT_W-1:0] mu_best;

  always @(posedge clk) begin
    cone_d_reg <= cone_sq;
  end

  genvar m;
  genvar t;
  genvar i;
  generate
    for (m = 0; m < `TQ_NMU; m = m + 1) begin : g_mu
      // only some fields of the record are read here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`TQ_CL_W-1:0] mu_rec = mu[m*`TQ_CL_W+:`TQ_CL_W];
      /* verilator lint_on UNUSEDSIGNAL */

      // -----------------------------------------------------------------------
      // Pair engines
      // -----------------------------------------------------------------------
      wire [N0*ENT_W-1:0] level0;

      for (t = 0; t < N0; t = t + 1) begin : g_trk
        // only some fields of the record are read here
        /* verilator lint_off UNUSEDSIGNAL */
        wire [`TQ_TRK_W-1:0] rec = trk[t*`TQ_TRK_W+:`TQ_TRK_W];
        /* verilator lint_on UNUSEDSIGNAL */
        wire [`TQ_DR2_W-1:0] dr2;
        wire                 hit;

        tq_link_pair u_pair (
            .clk    (clk),
            .a_eta  (rec[`TQ_TRK_ETA]),
            .a_phi  (rec[`TQ_TRK_PHI]),
            .b_eta  (mu_rec[`TQ_CL_ETA]),
            .b_phi  (mu_rec[`TQ_CL_PHI]),
            .pair_ok(mu_valid[m] & trk_valid[t]),
            .cone_sq(cone_d_reg),
            .dr2_reg(dr2),
            .hit_reg(hit)
        );

        assign level0[t*ENT_W+:ENT_W] = {hit, t[IDX_W-1:0], dr2};
      end

      // -----------------------------------------------------------------------
      // Argmin tree, two levels per stage
      // -----------------------------------------------------------------------
      wire [N1*ENT_W-1:0] level1;
      wire [N2*ENT_W-1:0] level2;
      reg  [N2*ENT_W-1:0] level2_reg;
      wire [N3*ENT_W-1:0] level3;
      wire [N4*ENT_W-1:0] level4;
      reg  [N4*ENT_W-1:0] level4_reg;
      wire [   ENT_W-1:0] level5;
      reg  [   ENT_W-1:0] best_reg;

      for (i = 0; i < N1; i = i + 1) begin : g_l1
        if (2 * i + 1 < N0) begin : g_pick
          assign level1[i*ENT_W+:ENT_W] = pick(
              level0[2*i*ENT_W+:ENT_W], level0[(2*i+1)*ENT_W+:ENT_W]
          );
        end else begin : g_pass
          assign level1[i*ENT_W+:ENT_W] = level0[2*i*ENT_W+:ENT_W];
        end
      end

      for (i = 0; i < N2; i = i + 1) begin : g_l2
        if (2 * i + 1 < N1) begin : g_pick
          assign level2[i*ENT_W+:ENT_W] = pick(
              level1[2*i*ENT_W+:ENT_W], level1[(2*i+1)*ENT_W+:ENT_W]
          );
        end else begin : g_pass
          assign level2[i*ENT_W+:ENT_W] = level1[2*i*ENT_W+:ENT_W];
        end
      end

      for (i = 0; i < N3; i = i + 1) begin : g_l3
        if (2 * i + 1 < N2) begin : g_pick
          assign level3[i*ENT_W+:ENT_W] = pick(
              level2_reg[2*i*ENT_W+:ENT_W], level2_reg[(2*i+1)*ENT_W+:ENT_W]
          );
        end else begin : g_pass
          assign level3[i*ENT_W+:ENT_W] = level2_reg[2*i*ENT_W+:ENT_W];
        end
      end

      for (i = 0; i < N4; i = i + 1) begin : g_l4
        if (2 * i + 1 < N3) begin : g_pick
          assign level4[i*ENT_W+:ENT_W] = pick(
              level3[2*i*ENT_W+:ENT_W], level3[(2*i+1)*ENT_W+:ENT_W]
          );
        end else begin : g_pass
          assign level4[i*ENT_W+:ENT_W] = level3[2*i*ENT_W+:ENT_W];
        end
      end

      if (N4 > 1) begin : g_l5_pick
        assign level5 = pick(level4_reg[0+:ENT_W], level4_reg[ENT_W+:ENT_W]);
      end else begin : g_l5_pass
        assign level5 = level4_reg[0+:ENT_W];
      end

      always @(posedge clk) begin
        level2_reg <= level2;
        level4_reg <= level4;
        best_reg   <= level5;
      end

      assign mu_best[m*ENT_W+:ENT_W] = best_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Muon tracks
  // ---------------------------------------------------------------------------
  // A track claimed by both muons is marked once; muon 1 then has no track
  // of its own, which needs no further action because a muon alone emits
  // nothing.
  integer k;
  reg [`TQ_NTRK-1:0] claimed;

  always @(*) begin
    claimed = {`TQ_NTRK{1'b0}};
    for (k = 0; k < `TQ_NMU; k = k + 1) begin
      if (mu_best[k*ENT_W+ENT_W-1]) begin
        claimed = claimed | ({{(`TQ_NTRK - 1) {1'b0}}, 1'b1} << mu_best[k*ENT_W+`TQ_DR2_W+:IDX_W]);
      end
    end
  end

  always @(posedge clk) begin
    muon_trk_reg <= claimed;
  end

endmodule
