// =============================================================================
// tq_jm_cone_engine.v : seeded-cone engine over its own bank copy
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_cone_engine #(
    parameter NCAND = `TQJ_NCAND,
    parameter NJET  = `TQJ_NJET
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         load,
    input  wire                         load_epoch,
    input  wire [NCAND*`TQJ_CAND_W-1:0] fill_bank,
    // only SEED_THR and CONE_R are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `TQJ_CFG_W-1:0] cfg_bank0,
    input  wire [       `TQJ_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [  NJET*`TQJ_JET_W-1:0] jets,
    output wire                         trunc
);

  // ===========================================================================
  // Sizes and loop steps
  // ===========================================================================
  localparam CAND_W = `TQJ_CAND_W;
  localparam JET_W = `TQJ_JET_W;
  localparam PT_W = `TQJ_PT_W;
  localparam ETA_W = `TQJ_ETA_W;
  localparam PHI_W = `TQJ_PHI_W;
  localparam DR_W = `TQJ_DR_W;
  localparam DR2_W = `TQJ_DR2_W;
  localparam R2_W = `TQJ_R2_W;
  localparam JPT_W = `TQJ_JPT_W;
  localparam CNT_W = `TQJ_NCONST_W;
  localparam ITER_W = `TQJ_ITER_W;
  localparam IDX_W = (NCAND > 1) ? $clog2(NCAND) : 1;
  localparam KEY_W = 1 + PT_W + IDX_W;
  localparam SUM_W = (PT_W + IDX_W > JPT_W) ? PT_W + IDX_W : JPT_W + 1;
  localparam STEP_W = 3;

  // The maximum tree and the pT sum both take four cycles, so the seed and
  // the previous jet's sum are ready on the same step.
  localparam integer TREE_STAGES = 4;
  localparam integer LAST_STEP = `TQJ_LOOP - 1;
  localparam [STEP_W-1:0] STEP_SEED = TREE_STAGES[STEP_W-1:0];
  localparam [STEP_W-1:0] STEP_CLAIM = LAST_STEP[STEP_W-1:0];
  localparam [ITER_W-1:0] ITER_PROBE = NJET[ITER_W-1:0];

  // distance arithmetic
  localparam signed [PHI_W:0] PHI_HIGH = `TQJ_PHI_HALF;
  localparam signed [PHI_W:0] PHI_LOW = -`TQJ_PHI_HALF;
  localparam signed [PHI_W:0] PHI_TURN = `TQJ_PHI_PERIOD;
  localparam [DR_W-1:0] DR_CLAMP = 1 << (DR_W - 1);

  // ===========================================================================
  // Iteration sequence
  // ===========================================================================
  // Iterations 0 to NJET-1 find the jets.  Iteration NJET is a probe that
  // runs the seed search alone, and its seed test is the truncation flag.
  // A load while the engine runs abandons that event, because its copy is
  // overwritten.  The scheduler never does this.
  reg               active_reg;
  reg  [STEP_W-1:0] step_reg;
  reg  [ITER_W-1:0] iter_reg;
  wire              step_last;
  wire              seed_step;
  wire              claim_step;
  wire              jet_step;
  wire              finish;

  assign step_last  = (step_reg == STEP_CLAIM);
  assign seed_step  = active_reg & (step_reg == STEP_SEED);
  assign claim_step = active_reg & step_last;
  assign jet_step   = seed_step & (iter_reg != {ITER_W{1'b0}});
  assign finish     = seed_step & (iter_reg == ITER_PROBE);

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      step_reg   <= {STEP_W{1'b0}};
      iter_reg   <= {ITER_W{1'b0}};
    end else if (load) begin
      active_reg <= 1'b1;
      step_reg   <= {STEP_W{1'b0}};
      iter_reg   <= {ITER_W{1'b0}};
    end else if (active_reg) begin
      active_reg <= ~finish;
      step_reg   <= step_last ? {STEP_W{1'b0}} : step_reg + 1'b1;
      if (step_last) begin
        iter_reg <= iter_reg + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Bank copy and event configuration
  // ===========================================================================
  reg  [NCAND*CAND_W-1:0] bank_reg;
  reg  [        PT_W-1:0] seed_thr_reg;
  reg  [        R2_W-1:0] r2_reg;
  wire [        PT_W-1:0] seed_thr;
  wire [ `TQJ_CONE_W-1:0] cone_r;

  assign seed_thr = load_epoch ? cfg_bank1[`TQJ_CFG_SEED_THR] : cfg_bank0[`TQJ_CFG_SEED_THR];
  assign cone_r   = load_epoch ? cfg_bank1[`TQJ_CFG_CONE_R] : cfg_bank0[`TQJ_CFG_CONE_R];

  always @(posedge clk) begin
    if (load) begin
      bank_reg <= fill_bank;
      seed_thr_reg <= seed_thr;
      r2_reg <= {{(R2_W - `TQJ_CONE_W) {1'b0}}, cone_r} * {{(R2_W - `TQJ_CONE_W) {1'b0}}, cone_r};
    end
  end

  // ===========================================================================
  // Claimed mask
  // ===========================================================================
  reg  [NCAND-1:0] claimed_reg;
  reg  [NCAND-1:0] members_reg;
  wire [NCAND-1:0] members;

  always @(posedge clk) begin
    if (!rst_n) begin
      claimed_reg <= {NCAND{1'b0}};
    end else if (load) begin
      claimed_reg <= {NCAND{1'b0}};
    end else if (claim_step) begin
      claimed_reg <= claimed_reg | members;
    end
  end

  always @(posedge clk) begin
    if (claim_step) begin
      members_reg <= members;
    end
  end

  // ===========================================================================
  // Slots
  // ===========================================================================
  wire [      NCAND-1:0] slot_use;
  wire [      NCAND-1:0] slot_open;
  wire [ NCAND*PT_W-1:0] slot_pt;
  wire [NCAND*ETA_W-1:0] slot_eta;
  wire [NCAND*PHI_W-1:0] slot_phi;
  wire [NCAND*KEY_W-1:0] keys;

  genvar i;
  generate
    for (i = 0; i < NCAND; i = i + 1) begin : g_unpack
      localparam [IDX_W-1:0] INDEX = i[IDX_W-1:0];
      wire [CAND_W-1:0] cand;

      assign cand                     = bank_reg[i*CAND_W+:CAND_W];
      assign slot_use[i]              = cand[`TQJ_CAND_USE];
      assign slot_pt[i*PT_W+:PT_W]    = cand[`TQJ_CAND_PT];
      assign slot_eta[i*ETA_W+:ETA_W] = cand[`TQJ_CAND_ETA];
      assign slot_phi[i*PHI_W+:PHI_W] = cand[`TQJ_CAND_PHI];

      // open flag on top, inverted index below, so the lower index wins a tie
      assign keys[i*KEY_W+:KEY_W]     = {slot_open[i], cand[`TQJ_CAND_PT], ~INDEX};
    end
  endgenerate

  assign slot_open = slot_use & ~claimed_reg;

  // ===========================================================================
  // Seed search, steps 0 to 3
  // ===========================================================================
  wire [KEY_W-1:0] best;

  tq_jm_cone_max #(
      .N    (NCAND),
      .KEY_W(KEY_W)
  ) u_max (
      .clk (clk),
      .keys(keys),
      .best(best)
  );

  // ===========================================================================
  // Seed fetch, step 4
  // ===========================================================================
  wire                winner_valid;
  wire    [ PT_W-1:0] winner_pt;
  wire    [IDX_W-1:0] winner_index;
  wire                winner_seed;
  wire    [NCAND-1:0] winner_hit;
  reg     [ETA_W-1:0] winner_eta;
  reg     [PHI_W-1:0] winner_phi;
  integer             n;

  assign winner_valid = best[KEY_W-1];
  assign winner_pt    = best[IDX_W+:PT_W];
  assign winner_index = ~best[IDX_W-1:0];
  assign winner_seed  = winner_valid & (winner_pt >= seed_thr_reg);

  generate
    for (i = 0; i < NCAND; i = i + 1) begin : g_hit
      localparam [IDX_W-1:0] INDEX = i[IDX_W-1:0];
      assign winner_hit[i] = (winner_index == INDEX);
    end
  endgenerate

  always @(*) begin
    winner_eta = {ETA_W{1'b0}};
    winner_phi = {PHI_W{1'b0}};
    for (n = 0; n < NCAND; n = n + 1) begin
      winner_eta = winner_eta | ({ETA_W{winner_hit[n]}} & slot_eta[n*ETA_W+:ETA_W]);
      winner_phi = winner_phi | ({PHI_W{winner_hit[n]}} & slot_phi[n*PHI_W+:PHI_W]);
    end
  end

  reg             seed_valid_reg;
  reg [ETA_W-1:0] seed_eta_reg;
  reg [PHI_W-1:0] seed_phi_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seed_valid_reg <= 1'b0;
    end else if (seed_step) begin
      seed_valid_reg <= winner_seed;
    end
  end

  always @(posedge clk) begin
    if (seed_step) begin
      seed_eta_reg <= winner_eta;
      seed_phi_reg <= winner_phi;
    end
  end

  // ===========================================================================
  // Cone test, steps 5 and 6
  // ===========================================================================
  wire [NCAND*DR2_W-1:0] dr2;

  generate
    for (i = 0; i < NCAND; i = i + 1) begin : g_cone
      wire signed [  ETA_W:0] eta_diff;
      wire        [  ETA_W:0] eta_mag;
      wire signed [  PHI_W:0] phi_diff;
      wire signed [  PHI_W:0] phi_wrap;
      wire        [  PHI_W:0] phi_mag;
      reg         [ DR_W-1:0] deta_reg;
      reg         [ DR_W-1:0] dphi_reg;
      wire        [DR2_W-1:0] deta_sq;
      wire        [DR2_W-1:0] dphi_sq;

      // differences, phi taken into [-720, 719], magnitudes clamped
      assign eta_diff = $signed(
          {slot_eta[(i+1)*ETA_W-1], slot_eta[i*ETA_W+:ETA_W]}
      ) - $signed(
          {seed_eta_reg[ETA_W-1], seed_eta_reg}
      );
      assign phi_diff = $signed(
          {slot_phi[(i+1)*PHI_W-1], slot_phi[i*PHI_W+:PHI_W]}
      ) - $signed(
          {seed_phi_reg[PHI_W-1], seed_phi_reg}
      );
      assign phi_wrap = (phi_diff >= PHI_HIGH) ? phi_diff - PHI_TURN :
          (phi_diff < PHI_LOW) ? phi_diff + PHI_TURN : phi_diff;
      assign eta_mag = eta_diff[ETA_W] ? -eta_diff : eta_diff;
      assign phi_mag = phi_wrap[PHI_W] ? -phi_wrap : phi_wrap;

      always @(posedge clk) begin
        deta_reg <= (eta_mag < {{(ETA_W + 1 - DR_W) {1'b0}}, DR_CLAMP}) ?
            eta_mag[DR_W-1:0] : DR_CLAMP;
        dphi_reg <= (phi_mag < {{(PHI_W + 1 - DR_W) {1'b0}}, DR_CLAMP}) ?
            phi_mag[DR_W-1:0] : DR_CLAMP;
      end

      // squares and their sum
      assign deta_sq = {{(DR2_W - DR_W) {1'b0}}, deta_reg} * {{(DR2_W - DR_W) {1'b0}}, deta_reg};
      assign dphi_sq = {{(DR2_W - DR_W) {1'b0}}, dphi_reg} * {{(DR2_W - DR_W) {1'b0}}, dphi_reg};
      assign dr2[i*DR2_W+:DR2_W] = deta_sq + dphi_sq;

      assign members[i] = seed_valid_reg & slot_open[i] &
          (dr2[i*DR2_W+:DR2_W] <= {{(DR2_W - R2_W) {1'b0}}, r2_reg});
    end
  endgenerate

  // ===========================================================================
  // Jet pT and constituent count, steps 0 to 3 of the next iteration
  // ===========================================================================
  wire [SUM_W-1:0] jet_sum;
  wire [CNT_W-1:0] jet_count;

  tq_jm_cone_sum #(
      .N    (NCAND),
      .IN_W (PT_W),
      .SUM_W(SUM_W),
      .CNT_W(CNT_W)
  ) u_sum (
      .clk    (clk),
      .members(members_reg),
      .terms  (slot_pt),
      .sum    (jet_sum),
      .count  (jet_count)
  );

  // ===========================================================================
  // Jet records
  // ===========================================================================
  // Jet t is written on the seed step of iteration t + 1, on the same edge
  // that replaces its seed, so it still reads the seed of iteration t.  A jet
  // that does not exist is written as all zero.
  wire             jet_sat;
  wire [JET_W-1:0] jet_word;

  assign jet_sat = |jet_sum[SUM_W-1:JPT_W];

  assign jet_word[`TQJ_JET_PT] = jet_sat ? `TQJ_JPT_MAX : jet_sum[JPT_W-1:0];
  assign jet_word[`TQJ_JET_ETA] = seed_valid_reg ? seed_eta_reg : {ETA_W{1'b0}};
  assign jet_word[`TQJ_JET_PHI] = seed_valid_reg ? seed_phi_reg : {PHI_W{1'b0}};
  assign jet_word[`TQJ_JET_NCONST] = jet_count;
  assign jet_word[`TQJ_JET_VALID] = seed_valid_reg;
  assign jet_word[`TQJ_JET_SAT] = jet_sat;

  reg [NJET*JET_W-1:0] jets_reg;

  genvar t;
  generate
    for (t = 0; t < NJET; t = t + 1) begin : g_jet
      localparam [ITER_W-1:0] AFTER = t + 1;
      always @(posedge clk) begin
        if (jet_step && iter_reg == AFTER) begin
          jets_reg[t*JET_W+:JET_W] <= jet_word;
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Truncation flag
  // ===========================================================================
  reg trunc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      trunc_reg <= 1'b0;
    end else if (finish) begin
      trunc_reg <= winner_seed;
    end
  end

  assign jets  = jets_reg;
  assign trunc = trunc_reg;

endmodule
