// =============================================================================
// tq_jm_outsort_rank_fv.sv : formal harness for the jet ranking core
// =============================================================================
module tq_jm_outsort_rank_fv #(
    parameter int NJET   = 4,
    parameter int KEY_W  = 2,
    parameter int RANK_W = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start,
    input logic [      NJET-1:0] exist,
    input logic [NJET*KEY_W-1:0] key
);

  logic                   done;
  logic [NJET*RANK_W-1:0] rank;

  tq_jm_outsort_rank #(
      .NJET  (NJET),
      .KEY_W (KEY_W),
      .RANK_W(RANK_W)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .start(start),
      .exist(exist),
      .key  (key),
      .done (done),
      .rank (rank)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset on the first cycle, then free.  Starts may come on any cycle.
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) assume (!rst_n);
  end

  // ===========================================================================
  // Inputs of each start, delayed to its done cycle
  // ===========================================================================
  logic [1:0]                 hist_start;
  logic [1:0][      NJET-1:0] hist_exist;
  logic [1:0][NJET*KEY_W-1:0] hist_key;

  always_ff @(posedge clk) begin
    if (!rst_n) hist_start <= '0;
    else hist_start <= {hist_start[0], start};
    hist_exist <= {hist_exist[0], exist};
    hist_key   <= {hist_key[0], key};
  end

  // ===========================================================================
  // Reference ranks
  // ===========================================================================
  logic [      NJET-1:0]             exp_exist;
  logic [NJET*KEY_W-1:0]             exp_key;
  logic [      NJET-1:0][RANK_W-1:0] exp_rank;
  logic [      NJET-1:0][      31:0] uses;

  assign exp_exist = hist_exist[1];
  assign exp_key   = hist_key[1];

  function automatic logic beats(int a, int b);
    if (exp_exist[a] != exp_exist[b]) return exp_exist[a];
    if (exp_exist[a] && exp_key[a*KEY_W+:KEY_W] != exp_key[b*KEY_W+:KEY_W])
      return exp_key[a*KEY_W+:KEY_W] > exp_key[b*KEY_W+:KEY_W];
    return a < b;
  endfunction

  always_comb begin
    for (int a = 0; a < NJET; a++) begin
      exp_rank[a] = '0;
      for (int b = 0; b < NJET; b++) if (b != a && beats(b, a)) exp_rank[a] = exp_rank[a] + 1'b1;
    end
    for (int q = 0; q < NJET; q++) begin
      uses[q] = 0;
      for (int a = 0; a < NJET; a++) if (int'(rank[a*RANK_W+:RANK_W]) == q) uses[q] = uses[q] + 1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!init) begin
      // fixed latency
      assert (done == hist_start[1]);

      if (done) begin
        // every rank below NJET taken by exactly one jet: no jet lost or
        // duplicated
        for (int q = 0; q < NJET; q++) assert (uses[q] == 1);

        // the order of the design specification
        for (int a = 0; a < NJET; a++) assert (rank[a*RANK_W+:RANK_W] == exp_rank[a]);
      end
    end
  end

  always_comb begin
    if (!init) begin
      cover (done && exp_exist == '0);
      cover (done && exp_exist == '1 && exp_key == '0);
      cover (done && exp_exist[0] == 1'b0 && exp_exist[NJET-1] == 1'b1 &&
             exp_key[0+:KEY_W] == exp_key[(NJET-1)*KEY_W+:KEY_W]);
    end
  end

endmodule
