// =============================================================================
// tq_jm_cone_chk.sv : tq_jm_cone and cone engine assertions
// =============================================================================
`include "tq_jm_defs.vh"

// =============================================================================
// Cone engine
// =============================================================================
module tq_jm_cone_engine_chk #(
    parameter int NCAND = 108,
    parameter int NJET  = 12,
    parameter int IDX_W = (NCAND > 1) ? $clog2(NCAND) : 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         load,
    input logic                         load_epoch,
    // only SEED_THR and CONE_R are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [       `TQJ_CFG_W-1:0] cfg_bank0,
    input logic [       `TQJ_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NCAND*`TQJ_CAND_W-1:0] bank_reg,
    input logic                         active_reg,
    input logic                         seed_step,
    input logic                         claim_step,
    input logic                         jet_step,
    input logic                         finish,
    input logic [            NCAND-1:0] claimed_reg,
    input logic [            NCAND-1:0] members,
    input logic                         winner_valid,
    input logic [            IDX_W-1:0] winner_index,
    input logic                         winner_seed,
    input logic                         seed_valid_reg,
    input logic [        `TQJ_PT_W-1:0] seed_thr_reg,
    input logic [        `TQJ_R2_W-1:0] r2_reg
);

  localparam int LOOP = `TQJ_LOOP;
  localparam int SEED_STEP = 4;
  localparam int FINISH_AGE = LOOP * NJET + SEED_STEP + 1;
  localparam int AGE_W = 8;

  // Simulation starts from random state, so nothing is checked before the
  // first reset.
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  // cycles since the load, 1 on the first iteration cycle
  logic             loaded_reg;
  logic [AGE_W-1:0] age_reg;
  logic             epoch_reg;
  logic [      4:0] claims_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_reg <= 1'b0;
      age_reg    <= '0;
      claims_reg <= '0;
    end else if (load) begin
      loaded_reg <= 1'b1;
      age_reg    <= AGE_W'(1);
      claims_reg <= '0;
    end else begin
      if (!(&age_reg)) age_reg <= age_reg + 1'b1;
      if (claim_step) claims_reg <= claims_reg + 1'b1;
    end
    if (load) epoch_reg <= load_epoch;
  end

  function automatic logic in_step(input logic [AGE_W-1:0] age, input int step, input int first,
                                   input int last);
    int a = int'(age) - 1 - step;
    return a >= 0 && a % LOOP == 0 && a / LOOP >= first && a / LOOP <= last;
  endfunction

  // event configuration of the latched epoch
  logic [  `TQJ_PT_W-1:0] cfg_seed_thr;
  logic [`TQJ_CONE_W-1:0] cfg_cone_r;
  logic [  `TQJ_R2_W-1:0] cfg_r2;

  assign cfg_seed_thr = epoch_reg ? cfg_bank1[`TQJ_CFG_SEED_THR] : cfg_bank0[`TQJ_CFG_SEED_THR];
  assign cfg_cone_r   = epoch_reg ? cfg_bank1[`TQJ_CFG_CONE_R] : cfg_bank0[`TQJ_CFG_CONE_R];
  assign cfg_r2       = `TQJ_R2_W'(cfg_cone_r) * `TQJ_R2_W'(cfg_cone_r);

  // candidate fields of the copy, and the open slots
  logic [NCAND-1:0]                 open;
  logic [NCAND-1:0]                 use_flag;
  logic [NCAND-1:0][ `TQJ_PT_W-1:0] pt;
  logic [NCAND-1:0][`TQJ_ETA_W-1:0] eta;
  logic [NCAND-1:0][`TQJ_PHI_W-1:0] phi;

  always_comb begin
    for (int i = 0; i < NCAND; i++) begin
      logic [`TQJ_CAND_W-1:0] cand;
      cand = bank_reg[i*`TQJ_CAND_W+:`TQJ_CAND_W];
      pt[i] = cand[`TQJ_CAND_PT];
      eta[i] = cand[`TQJ_CAND_ETA];
      phi[i] = cand[`TQJ_CAND_PHI];
      use_flag[i] = cand[`TQJ_CAND_USE];
    end
    open = use_flag & ~claimed_reg;
  end

  // reference seed, the open slot of highest pT and lowest index
  logic             ref_any;
  logic [IDX_W-1:0] ref_seed;
  logic [IDX_W-1:0] seed_index_reg;

  always_comb begin
    ref_any  = 1'b0;
    ref_seed = '0;
    for (int i = 0; i < NCAND; i++) begin
      if (open[i] && (!ref_any || pt[i] > pt[ref_seed])) begin
        ref_any  = 1'b1;
        ref_seed = IDX_W'(i);
      end
    end
  end

  always_ff @(posedge clk) if (seed_step) seed_index_reg <= ref_seed;

  // reference cone around that seed, spelled out as in the specification
  logic [NCAND-1:0] ref_members;

  always_comb begin
    int seed_eta;
    int seed_phi;
    seed_eta = int'($signed(eta[seed_index_reg]));
    seed_phi = int'($signed(phi[seed_index_reg]));
    for (int i = 0; i < NCAND; i++) begin
      int deta;
      int dphi;
      deta = int'($signed(eta[i])) - seed_eta;
      dphi = int'($signed(phi[i])) - seed_phi;
      dphi = ((dphi + `TQJ_PHI_HALF + 2 * `TQJ_PHI_PERIOD) % `TQJ_PHI_PERIOD) - `TQJ_PHI_HALF;
      deta = deta < 0 ? -deta : deta;
      dphi = dphi < 0 ? -dphi : dphi;
      deta = deta > 128 ? 128 : deta;
      dphi = dphi > 128 ? 128 : dphi;
      ref_members[i] = seed_valid_reg && open[i] && deta * deta + dphi * dphi <= int'(r2_reg);
    end
  end

  // ---------------------------------------------------------------------------
  // Bank copy
  // ---------------------------------------------------------------------------
  a_load_idle :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) load |-> !active_reg);

  a_copy_held :
  assert property (@(posedge clk) disable iff (!armed) !load |=> $stable(bank_reg));

  a_event_config :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      active_reg |-> seed_thr_reg == cfg_seed_thr && r2_reg == cfg_r2);

  // ---------------------------------------------------------------------------
  // Iterations
  // ---------------------------------------------------------------------------
  a_claim_spacing :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      claim_step == (loaded_reg && in_step(
      age_reg, LOOP - 1, 0, NJET - 1
  )));

  a_seed_spacing :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      seed_step == (loaded_reg && in_step(
      age_reg, SEED_STEP, 0, NJET
  )));

  a_jet_spacing :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) jet_step == (loaded_reg && in_step(
      age_reg, SEED_STEP, 1, NJET
  )));

  a_finish :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      finish == (loaded_reg && int'(age_reg) == FINISH_AGE));

  a_iteration_count :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      finish |-> int'(claims_reg) == NJET);

  // ---------------------------------------------------------------------------
  // Seeds and claims
  // ---------------------------------------------------------------------------
  a_seed_is_max :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      seed_step |-> winner_valid == ref_any && (!ref_any || winner_index == ref_seed));

  a_seed_threshold :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      seed_step |-> winner_seed == (ref_any && pt[ref_seed] >= seed_thr_reg));

  a_claim_once :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      claim_step |-> (members & claimed_reg) == '0);

  a_claim_contributes :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      claim_step |-> (members & ~use_flag) == '0);

  a_claim_cone :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      claim_step |-> members == ref_members);

  a_claim_seed :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      claim_step && seed_valid_reg |-> members[seed_index_reg]);

endmodule

bind tq_jm_cone_engine tq_jm_cone_engine_chk #(
    .NCAND(NCAND),
    .NJET (NJET),
    .IDX_W(IDX_W)
) u_chk (.*);

// =============================================================================
// Engine pair
// =============================================================================
module tq_jm_cone_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  cone_load,
    input logic                  cone_load_sel,
    // only the parity of the event number is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [`TQJ_TAG_W-1:0] cone_load_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  os_rank,
    input logic                  os_rank_sel
);

  localparam int RANK_AGE = `TQJ_T_RANK - `TQJ_T_LOAD;
  localparam int AGE_W = 8;

  logic armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  // events loaded and not yet ranked, per engine
  logic [      1:0] pending_reg;
  logic [AGE_W-1:0] age_reg     [2];

  always_ff @(posedge clk) begin
    for (int e = 0; e < 2; e++) begin
      if (!rst_n) begin
        pending_reg[e] <= 1'b0;
        age_reg[e]     <= '0;
      end else if (cone_load && int'(cone_load_sel) == e) begin
        pending_reg[e] <= 1'b1;
        age_reg[e]     <= AGE_W'(1);
      end else begin
        if (os_rank && int'(os_rank_sel) == e) pending_reg[e] <= 1'b0;
        if (!(&age_reg[e])) age_reg[e] <= age_reg[e] + 1'b1;
      end
    end
  end

  a_load_parity :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      cone_load |-> cone_load_sel == cone_load_tag[0]);

  // The copy of an engine is its event's until the event is ranked.
  a_copy_not_reloaded :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      cone_load |-> !pending_reg[cone_load_sel]);

  a_rank_after_load :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      os_rank |-> pending_reg[os_rank_sel] && int'(age_reg[os_rank_sel]) == RANK_AGE);

endmodule

bind tq_jm_cone tq_jm_cone_chk u_chk (.*);
