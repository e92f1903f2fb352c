// =============================================================================
// tq_link_sum.v : calorimeter sums and neutral residuals
// =============================================================================
`include "tq_defs.vh"

module tq_link_sum #(
    parameter CL_IDX_W = 4
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            link_load,
    input  wire [            `TQ_NTRK-1:0] muon_trk,
    input  wire [            `TQ_NTRK-1:0] first,
    input  wire [            `TQ_NTRK-1:0] elec,
    input  wire [            `TQ_NTRK-1:0] em_link_valid,
    input  wire [   `TQ_NTRK*CL_IDX_W-1:0] em_link_idx,
    input  wire [            `TQ_NTRK-1:0] had_link_valid,
    input  wire [   `TQ_NTRK*CL_IDX_W-1:0] had_link_idx,
    input  wire [   `TQ_NTRK*`TQ_PT_W-1:0] em_link_pt,
    input  wire [       `TQ_TRK_BUS_W-1:0] trk,
    input  wire [       `TQ_HAD_BUS_W-1:0] had,
    input  wire [            `TQ_NHAD-1:0] had_valid,
    input  wire [        `TQ_EM_BUS_W-1:0] em,
    input  wire [             `TQ_NEM-1:0] em_valid,
    input  wire [`TQ_RES_N*`TQ_RES_EW-1:0] res_lut,
    input  wire [            `TQ_PT_W-1:0] em_thr,
    output reg  [            `TQ_NTRK-1:0] muon_reg,
    output reg  [            `TQ_NTRK-1:0] elec_out_reg,
    output reg  [             `TQ_NNE-1:0] ne_valid_reg,
    output reg  [    `TQ_NNE*`TQ_PT_W-1:0] ne_pt_reg
);

  localparam SLOTS = 1 << CL_IDX_W;
  localparam LANES = 2;
  localparam SUM_W = 20;
  localparam REM_W = SUM_W + 1;
  localparam PT_MAX = `TQ_PT_MAX;
  localparam RES_IDX_W = 4;
  localparam [RES_IDX_W-1:0] RES_IDX_MAX = {RES_IDX_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Link roles per track
  // ---------------------------------------------------------------------------
  // hadronic: counted in T(h), em_merge: carries pT(e(t)) into h(t),
  // unlinked: counted in U(e(t)), blocks: e(t) is consumed or merged
  reg  [         `TQ_NTRK-1:0] hadronic_reg;
  reg  [         `TQ_NTRK-1:0] em_merge_reg;
  reg  [         `TQ_NTRK-1:0] unlinked_reg;
  reg  [         `TQ_NTRK-1:0] blocks_reg;
  reg  [`TQ_NTRK*CL_IDX_W-1:0] had_idx_reg;
  reg  [`TQ_NTRK*CL_IDX_W-1:0] em_idx_reg;
  reg  [`TQ_NTRK*`TQ_PT_W-1:0] trk_pt_reg;
  reg  [`TQ_NTRK*`TQ_PT_W-1:0] em_link_pt_reg;
  reg  [`TQ_NHAD*`TQ_PT_W-1:0] had_pt_reg;
  reg  [         `TQ_NHAD-1:0] had_ok_reg;
  reg  [ `TQ_NEM*`TQ_PT_W-1:0] em_pt_reg;
  reg  [          `TQ_NEM-1:0] em_ok_reg;

  // clusters padded to the slot count, so that every lane index is in range
  wire [   SLOTS*`TQ_PT_W-1:0] had_pt_pad = {{((SLOTS - `TQ_NHAD) * `TQ_PT_W) {1'b0}}, had_pt_reg};
  wire [            SLOTS-1:0] had_ok_pad = {{(SLOTS - `TQ_NHAD) {1'b0}}, had_ok_reg};
  wire [   SLOTS*`TQ_PT_W-1:0] em_pt_pad = {{((SLOTS - `TQ_NEM) * `TQ_PT_W) {1'b0}}, em_pt_reg};
  wire [            SLOTS-1:0] em_ok_pad = {{(SLOTS - `TQ_NEM) {1'b0}}, em_ok_reg};

  wire [         `TQ_NTRK-1:0] em_member = em_link_valid & ~muon_trk;

  genvar t;
  genvar c;
  genvar l;
  generate
    for (t = 0; t < `TQ_NTRK; t = t + 1) begin : g_trk
      // only some fields of the record are read here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`TQ_TRK_W-1:0] rec = trk[t*`TQ_TRK_W+:`TQ_TRK_W];
      /* verilator lint_on UNUSEDSIGNAL */
      always @(posedge clk) begin
        if (link_load) begin
          trk_pt_reg[t*`TQ_PT_W+:`TQ_PT_W] <= rec[`TQ_TRK_PT];
        end
      end
    end

    for (c = 0; c < `TQ_NHAD; c = c + 1) begin : g_had
      // only some fields of the record are read here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`TQ_CL_W-1:0] rec = had[c*`TQ_CL_W+:`TQ_CL_W];
      /* verilator lint_on UNUSEDSIGNAL */
      always @(posedge clk) begin
        if (link_load) begin
          had_pt_reg[c*`TQ_PT_W+:`TQ_PT_W] <= rec[`TQ_CL_PT];
        end
      end
    end

    for (c = 0; c < `TQ_NEM; c = c + 1) begin : g_em
      // only some fields of the record are read here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`TQ_CL_W-1:0] rec = em[c*`TQ_CL_W+:`TQ_CL_W];
      /* verilator lint_on UNUSEDSIGNAL */
      always @(posedge clk) begin
        if (link_load) begin
          em_pt_reg[c*`TQ_PT_W+:`TQ_PT_W] <= rec[`TQ_CL_PT];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (link_load) begin
      muon_reg       <= muon_trk;
      elec_out_reg   <= elec;
      hadronic_reg   <= had_link_valid & ~muon_trk & ~elec;
      em_merge_reg   <= first & ~elec & had_link_valid;
      unlinked_reg   <= em_member & ~had_link_valid;
      blocks_reg     <= first & (elec | had_link_valid);
      had_idx_reg    <= had_link_idx;
      em_idx_reg     <= em_link_idx;
      em_link_pt_reg <= em_link_pt;
      had_ok_reg     <= had_valid;
      em_ok_reg      <= em_valid;
    end
  end

  // res_lut and em_thr are not registered here. They hold the region's
  // values from cycle 15 to 22, which covers the LUT reads of every slot and
  // the EM threshold of slots 0 to 5, the only slots that carry EM clusters.

  // ---------------------------------------------------------------------------
  // Slot sequencer
  // ---------------------------------------------------------------------------
  // Slot j serves hadronic and EM clusters 2j and 2j+1.
  localparam SLOT_W = CL_IDX_W - 1;
  localparam DEPTH = 5;

  reg [           SLOT_W-1:0] slot_reg;
  reg                         slot_active_reg;
  reg [            DEPTH-1:1] stage_active_reg;
  reg [SLOT_W*DEPTH-1:SLOT_W] stage_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_reg         <= {SLOT_W{1'b0}};
      slot_active_reg  <= 1'b0;
      stage_active_reg <= {(DEPTH - 1) {1'b0}};
    end else begin
      if (link_load) begin
        slot_reg        <= {SLOT_W{1'b0}};
        slot_active_reg <= 1'b1;
      end else if (slot_active_reg) begin
        slot_reg        <= slot_reg + 1'b1;
        slot_active_reg <= (slot_reg != {SLOT_W{1'b1}});
      end
      stage_active_reg <= {stage_active_reg[DEPTH-2:1], slot_active_reg};
    end
  end

  always @(posedge clk) begin
    stage_slot_reg <= {stage_slot_reg[SLOT_W*(DEPTH-1)-1:SLOT_W], slot_reg};
  end

  wire [        SLOT_W-1:0] write_slot = stage_slot_reg[SLOT_W*(DEPTH-1)+:SLOT_W];
  wire                      write_en = stage_active_reg[DEPTH-1];

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  wire [         LANES-1:0] had_write;
  wire [         LANES-1:0] em_write;
  wire [LANES*`TQ_PT_W-1:0] had_out_pt;
  wire [LANES*`TQ_PT_W-1:0] em_out_pt;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [         CL_IDX_W-1:0] sel = {slot_reg, l[0]};

      // masked terms
      wire [`TQ_NTRK*`TQ_PT_W-1:0] track_terms;
      wire [`TQ_NTRK*`TQ_PT_W-1:0] merge_terms;
      wire [`TQ_NTRK*`TQ_PT_W-1:0] photon_terms;
      wire [         `TQ_NTRK-1:0] blocked_by;

      for (t = 0; t < `TQ_NTRK; t = t + 1) begin : g_term
        wire on_had = (had_idx_reg[t*CL_IDX_W+:CL_IDX_W] == sel);
        wire on_em = (em_idx_reg[t*CL_IDX_W+:CL_IDX_W] == sel);
        wire [`TQ_PT_W-1:0] pt = trk_pt_reg[t*`TQ_PT_W+:`TQ_PT_W];
        wire [`TQ_PT_W-1:0] ept = em_link_pt_reg[t*`TQ_PT_W+:`TQ_PT_W];
        assign track_terms[t*`TQ_PT_W+:`TQ_PT_W]  = (hadronic_reg[t] & on_had) ? pt : {`TQ_PT_W{1'b0}};
        assign merge_terms[t*`TQ_PT_W+:`TQ_PT_W]  = (em_merge_reg[t] & on_had) ? ept : {`TQ_PT_W{1'b0}};
        assign photon_terms[t*`TQ_PT_W+:`TQ_PT_W] = (unlinked_reg[t] & on_em) ? pt : {`TQ_PT_W{1'b0}};
        assign blocked_by[t] = blocks_reg[t] & on_em;
      end

      // cluster side, aligned with the tree outputs
      localparam PIPE = 3;
      reg [PIPE*`TQ_PT_W-1:0] had_pt_pipe_reg;
      reg [         PIPE-1:0] had_ok_pipe_reg;
      reg [PIPE*`TQ_PT_W-1:0] em_pt_pipe_reg;
      reg [         PIPE-1:0] photon_ok_pipe_reg;

      always @(posedge clk) begin
        had_pt_pipe_reg <= {
          had_pt_pipe_reg[0+:(PIPE-1)*`TQ_PT_W], had_pt_pad[sel*`TQ_PT_W+:`TQ_PT_W]
        };
        had_ok_pipe_reg <= {had_ok_pipe_reg[0+:PIPE-1], had_ok_pad[sel]};
        em_pt_pipe_reg <= {em_pt_pipe_reg[0+:(PIPE-1)*`TQ_PT_W], em_pt_pad[sel*`TQ_PT_W+:`TQ_PT_W]};
        photon_ok_pipe_reg <= {photon_ok_pipe_reg[0+:PIPE-1], em_ok_pad[sel] & ~(|blocked_by)};
      end

      wire [`TQ_PT_W-1:0] had_pt_q = had_pt_pipe_reg[(PIPE-1)*`TQ_PT_W+:`TQ_PT_W];
      wire                had_ok_q = had_ok_pipe_reg[PIPE-1];
      wire [`TQ_PT_W-1:0] em_pt_q = em_pt_pipe_reg[(PIPE-1)*`TQ_PT_W+:`TQ_PT_W];
      wire                photon_ok_q = photon_ok_pipe_reg[PIPE-1];

      // sums
      wire [   SUM_W-1:0] track_sum;
      wire [   SUM_W-1:0] merge_sum;
      wire [   SUM_W-1:0] photon_sum;

      tq_link_tree u_track_tree (
          .clk    (clk),
          .terms  (track_terms),
          .sum_reg(track_sum)
      );

      tq_link_tree u_merge_tree (
          .clk    (clk),
          .terms  (merge_terms),
          .sum_reg(merge_sum)
      );

      tq_link_tree u_photon_tree (
          .clk    (clk),
          .terms  (photon_terms),
          .sum_reg(photon_sum)
      );

      // resolution and residuals
      reg  [`TQ_RES_EW-1:0] res_reg;
      reg  [     REM_W-1:0] had_rem_reg;
      reg                   had_ok_res_reg;
      reg  [     REM_W-1:0] em_rem_reg;
      reg                   photon_ok_res_reg;

      wire [     SUM_W-1:0] res_idx_full = track_sum >> `TQ_RES_IDX_SHIFT;
      wire                  res_idx_over = |res_idx_full[SUM_W-1:RES_IDX_W];
      wire [ RES_IDX_W-1:0] res_idx = res_idx_over ? RES_IDX_MAX : res_idx_full[RES_IDX_W-1:0];

      always @(posedge clk) begin
        res_reg <= res_lut[res_idx*`TQ_RES_EW+:`TQ_RES_EW];
        had_rem_reg     <= {{(REM_W - `TQ_PT_W) {1'b0}}, had_pt_q} + {1'b0, merge_sum} - {1'b0, track_sum};
        had_ok_res_reg <= had_ok_q;
        em_rem_reg <= {{(REM_W - `TQ_PT_W) {1'b0}}, em_pt_q} - {1'b0, photon_sum};
        photon_ok_res_reg <= photon_ok_q;
      end

      wire had_pass = ~had_rem_reg[REM_W-1] & (had_rem_reg > {{(REM_W - `TQ_RES_EW) {1'b0}}, res_reg});
      wire em_pass = ~em_rem_reg[REM_W-1] & (em_rem_reg > {{(REM_W - `TQ_PT_W) {1'b0}}, em_thr});
      wire had_big = |had_rem_reg[REM_W-2:`TQ_PT_W];

      assign had_write[l] = had_ok_res_reg & had_pass;
      assign em_write[l] = photon_ok_res_reg & em_pass;
      assign had_out_pt[l*`TQ_PT_W+:`TQ_PT_W] = had_big ? PT_MAX : had_rem_reg[`TQ_PT_W-1:0];
      assign em_out_pt[l*`TQ_PT_W+:`TQ_PT_W] = em_rem_reg[`TQ_PT_W-1:0];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Residual slots
  // ---------------------------------------------------------------------------
  generate
    for (c = 0; c < `TQ_NNE; c = c + 1) begin : g_slot
      localparam IS_HAD = (c < `TQ_NHAD);
      localparam CL = IS_HAD ? c : c - `TQ_NHAD;
      localparam LANE = CL % LANES;
      localparam SLOT = CL / LANES;

      always @(posedge clk) begin
        if (write_en && (write_slot == SLOT[SLOT_W-1:0])) begin
          if (IS_HAD) begin
            ne_valid_reg[c]                 <= had_write[LANE];
            ne_pt_reg[c*`TQ_PT_W+:`TQ_PT_W] <= had_out_pt[LANE*`TQ_PT_W+:`TQ_PT_W];
          end else begin
            ne_valid_reg[c]                 <= em_write[LANE];
            ne_pt_reg[c*`TQ_PT_W+:`TQ_PT_W] <= em_out_pt[LANE*`TQ_PT_W+:`TQ_PT_W];
          end
        end
      end
    end
  endgenerate

endmodule
