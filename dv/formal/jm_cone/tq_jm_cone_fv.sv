// =============================================================================
// tq_jm_cone_fv.sv : formal harness for one cone engine
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_cone_fv #(
    parameter int NCAND = 6,
    parameter int NJET  = 3
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         load,
    input logic                         load_epoch,
    input logic [NCAND*`TQJ_CAND_W-1:0] fill_bank,
    input logic [       `TQJ_CFG_W-1:0] cfg_bank0,
    input logic [       `TQJ_CFG_W-1:0] cfg_bank1
);

  localparam int LOOP = `TQJ_LOOP;
  localparam int SEED_STEP = 4;
  localparam int FINISH_AGE = LOOP * NJET + SEED_STEP + 1;
  localparam int IDX_W = $clog2(NCAND);
  localparam int AGE_W = 6;

  logic [NJET*`TQJ_JET_W-1:0] jets;
  logic                       trunc;

  tq_jm_cone_engine #(
      .NCAND(NCAND),
      .NJET (NJET)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (load),
      .load_epoch(load_epoch),
      .fill_bank (fill_bank),
      .cfg_bank0 (cfg_bank0),
      .cfg_bank1 (cfg_bank1),
      .jets      (jets),
      .trunc     (trunc)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset on the first cycle, then free.  Loads may come on any cycle, even
  // while the engine runs, so the claim properties hold for any load pattern.
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) assume (!rst_n);
  end

  // ===========================================================================
  // Claims of each slot since the load, and cycles since the load
  // ===========================================================================
  logic [NCAND-1:0][1:0] claims_reg;
  logic                  loaded_reg;
  logic [AGE_W-1:0]      age_reg;
  logic [      2:0]      iterations_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || load) begin
      claims_reg     <= '0;
      iterations_reg <= '0;
    end else if (dut.claim_step) begin
      iterations_reg <= iterations_reg + 1'b1;
      for (int i = 0; i < NCAND; i++)
      if (dut.members[i] && claims_reg[i] != 2'd3) claims_reg[i] <= claims_reg[i] + 1'b1;
    end

    if (!rst_n) begin
      loaded_reg <= 1'b0;
      age_reg    <= '0;
    end else if (load) begin
      loaded_reg <= 1'b1;
      age_reg    <= AGE_W'(1);
    end else if (!(&age_reg)) begin
      age_reg <= age_reg + 1'b1;
    end
  end

  function automatic logic in_step(input logic [AGE_W-1:0] age, input int step, input int first,
                                   input int last);
    int a = int'(age) - 1 - step;
    return a >= 0 && a % LOOP == 0 && a / LOOP >= first && a / LOOP <= last;
  endfunction

  // ===========================================================================
  // Reference seed
  // ===========================================================================
  logic [NCAND-1:0][`TQJ_PT_W-1:0] pt;
  logic [NCAND-1:0]                use_flag;
  logic [NCAND-1:0]                open;
  logic                            ref_any;
  logic [IDX_W-1:0]                ref_seed;

  always_comb begin
    for (int i = 0; i < NCAND; i++) begin
      pt[i]       = dut.bank_reg[i*`TQJ_CAND_W+:`TQJ_PT_W];
      use_flag[i] = dut.bank_reg[i*`TQJ_CAND_W+`TQJ_CAND_USE];
    end
    open = use_flag & ~dut.claimed_reg;
    ref_any = 1'b0;
    ref_seed = '0;
    for (int i = 0; i < NCAND; i++) begin
      if (open[i] && (!ref_any || pt[i] > pt[ref_seed])) begin
        ref_any  = 1'b1;
        ref_seed = IDX_W'(i);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!init && rst_n) begin
      // no slot is claimed by two jets, and the mask is the union of the jets
      for (int i = 0; i < NCAND; i++) begin
        assert (claims_reg[i] <= 2'd1);
        assert (claims_reg[i][0] == dut.claimed_reg[i]);
      end

      // a claim takes only open slots, so every member contributes
      if (dut.claim_step) begin
        assert ((dut.members & dut.claimed_reg) == '0);
        assert ((dut.members & ~use_flag) == '0);
      end

      // exactly NJET iterations a load, seven cycles apart, then the probe
      assert (dut.claim_step == (loaded_reg && in_step(age_reg, LOOP - 1, 0, NJET - 1)));
      assert (dut.seed_step == (loaded_reg && in_step(age_reg, SEED_STEP, 0, NJET)));
      assert (dut.finish == (loaded_reg && int'(age_reg) == FINISH_AGE));
      if (dut.finish) assert (int'(iterations_reg) == NJET);

      // the seed is the open slot of highest pT and lowest index
      if (dut.seed_step) begin
        assert (dut.winner_valid == ref_any);
        if (ref_any) assert (dut.winner_index == ref_seed);
      end

      // sequence state against the age, which makes the above inductive
      assert (dut.active_reg == (loaded_reg && int'(age_reg) <= FINISH_AGE));
      if (dut.active_reg)
        assert (int'(age_reg) == 1 + LOOP * int'(dut.iter_reg) + int'(dut.step_reg));
      assert (int'(dut.step_reg) < LOOP);
    end
  end

  // reachability; jets and the flag are written on the edge after finish
  logic finished_reg;

  always_ff @(posedge clk) finished_reg <= rst_n && dut.finish;

  always_comb begin
    if (!init && rst_n) begin
      cover (finished_reg && jets[(NJET-1)*`TQJ_JET_W+`TQJ_JET_VALID] && trunc);
      cover (dut.claim_step && $countones(dut.members) >= 3);
      cover (dut.active_reg && dut.claimed_reg == '1);
    end
  end

endmodule
