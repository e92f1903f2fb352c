// =============================================================================
// tq_link_match.v : cluster stream and best match per track
// =============================================================================
`include "tq_defs.vh"

module tq_link_match #(
    parameter NCL      = `TQ_NHAD,
    parameter CL_IDX_W = 4
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [    `TQ_TRK_BUS_W-1:0] trk,
    input  wire [         `TQ_NTRK-1:0] trk_valid,
    input  wire [     NCL*`TQ_CL_W-1:0] cl,
    input  wire [              NCL-1:0] cl_valid,
    input  wire [        `TQ_DR2_W-2:0] cone_sq,
    input  wire                         stream_active,
    input  wire [         CL_IDX_W-2:0] pair_index,
    output wire [         `TQ_NTRK-1:0] best_valid,
    output wire [`TQ_NTRK*CL_IDX_W-1:0] best_idx
);

  localparam LANES = 2;
  localparam PAIR_W = CL_IDX_W - 1;
  localparam SLOTS = 1 << CL_IDX_W;
  localparam POS_W = 2 * `TQ_LOC_W;

  // ---------------------------------------------------------------------------
  // Lane select
  // ---------------------------------------------------------------------------
  // Clusters are padded to 16 entries so that pair k always reads 2k and 2k+1.
  wire [SLOTS*POS_W-1:0] cl_pos;
  wire [      SLOTS-1:0] cl_ok;

  genvar c;
  generate
    for (c = 0; c < SLOTS; c = c + 1) begin : g_pad
      if (c < NCL) begin : g_real
        // only some fields of the record are read here
        /* verilator lint_off UNUSEDSIGNAL */
        wire [`TQ_CL_W-1:0] rec = cl[c*`TQ_CL_W+:`TQ_CL_W];
        /* verilator lint_on UNUSEDSIGNAL */
        assign cl_pos[c*POS_W+:POS_W] = {rec[`TQ_CL_ETA], rec[`TQ_CL_PHI]};
        assign cl_ok[c]               = cl_valid[c];
      end else begin : g_none
        assign cl_pos[c*POS_W+:POS_W] = {POS_W{1'b0}};
        assign cl_ok[c]               = 1'b0;
      end
    end
  endgenerate

  wire [LANES*POS_W-1:0] lane_pos = cl_pos[pair_index*LANES*POS_W+:LANES*POS_W];
  wire [      LANES-1:0] lane_ok = cl_ok[pair_index*LANES+:LANES] & {LANES{stream_active}};

  reg  [     PAIR_W-1:0] pair_d_reg;
  reg  [     PAIR_W-1:0] pair_q_reg;
  reg  [  `TQ_DR2_W-2:0] cone_d_reg;

  always @(posedge clk) begin
    pair_d_reg <= pair_index;
    pair_q_reg <= pair_d_reg;
    cone_d_reg <= cone_sq;
  end

  // ---------------------------------------------------------------------------
  // Pair engines and best-match trackers
  // ---------------------------------------------------------------------------
  wire first_pair = (pair_q_reg == {PAIR_W{1'b0}});

  genvar t;
  genvar l;
  generate
    for (t = 0; t < `TQ_NTRK; t = t + 1) begin : g_trk
      // only some fields of the record are read here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [      `TQ_TRK_W-1:0] rec = trk[t*`TQ_TRK_W+:`TQ_TRK_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [LANES*`TQ_DR2_W-1:0] dr2;
      wire [          LANES-1:0] hit;

      for (l = 0; l < LANES; l = l + 1) begin : g_lane
        tq_link_pair u_pair (
            .clk    (clk),
            .a_eta  (rec[`TQ_TRK_ETA]),
            .a_phi  (rec[`TQ_TRK_PHI]),
            .b_eta  (lane_pos[l*POS_W+`TQ_LOC_W+:`TQ_LOC_W]),
            .b_phi  (lane_pos[l*POS_W+:`TQ_LOC_W]),
            .pair_ok(lane_ok[l] & trk_valid[t]),
            .cone_sq(cone_d_reg),
            .dr2_reg(dr2[l*`TQ_DR2_W+:`TQ_DR2_W]),
            .hit_reg(hit[l])
        );
      end

      reg best_valid_reg;
      reg [CL_IDX_W-1:0] best_idx_reg;
      reg [`TQ_DR2_W-1:0] best_dr2_reg;

      // Lane 0 holds the lower index, so it wins a tie with lane 1, and the
      // held best wins a tie with either.
      wire keep = best_valid_reg & ~first_pair;
      wire [`TQ_DR2_W-1:0] dr2_lo = dr2[0+:`TQ_DR2_W];
      wire [`TQ_DR2_W-1:0] dr2_hi = dr2[`TQ_DR2_W+:`TQ_DR2_W];
      wire take0 = hit[0] & (~keep | (dr2_lo < best_dr2_reg)) & (~hit[1] | (dr2_lo <= dr2_hi));
      wire take1 = hit[1] & (~keep | (dr2_hi < best_dr2_reg)) & (~hit[0] | (dr2_hi < dr2_lo));

      always @(posedge clk) begin
        if (!rst_n) begin
          best_valid_reg <= 1'b0;
        end else begin
          best_valid_reg <= keep | take0 | take1;
        end
      end

      always @(posedge clk) begin
        if (take0) begin
          best_idx_reg <= {pair_q_reg, 1'b0};
          best_dr2_reg <= dr2_lo;
        end else if (take1) begin
          best_idx_reg <= {pair_q_reg, 1'b1};
          best_dr2_reg <= dr2_hi;
        end
      end

      assign best_valid[t]                  = best_valid_reg;
      assign best_idx[t*CL_IDX_W+:CL_IDX_W] = best_idx_reg;
    end
  endgenerate

endmodule
