// =============================================================================
// tq_jm_outsort_rank.v : pairwise jet ranking by pT and iteration
// =============================================================================
module tq_jm_outsort_rank #(
    parameter NJET   = 12,
    parameter KEY_W  = 16,
    parameter RANK_W = (NJET > 1) ? $clog2(NJET) : 1
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   start,
    input  wire [       NJET-1:0] exist,
    input  wire [ NJET*KEY_W-1:0] key,
    output wire                   done,
    output wire [NJET*RANK_W-1:0] rank
);

  localparam NPAIR = NJET * (NJET - 1) / 2;
  localparam PAIR_W = (NPAIR > 0) ? NPAIR : 1;

  // ===========================================================================
  // Pairwise compares
  // ===========================================================================
  // Pair (a, b) with a < b holds one bit, set when the later jet b beats the
  // earlier jet a.  The earlier jet wins every tie, including two jets that
  // do not exist.
  wire [PAIR_W-1:0] later_wins;
  reg  [PAIR_W-1:0] later_wins_reg;
  reg               cmp_valid_reg;

  genvar a;
  genvar b;
  generate
    if (NPAIR == 0) begin : g_single
      assign later_wins = 1'b0;
    end
    for (a = 0; a < NJET; a = a + 1) begin : g_first
      for (b = a + 1; b < NJET; b = b + 1) begin : g_second
        localparam PAIR = a * (2 * NJET - a - 1) / 2 + (b - a - 1);
        assign later_wins[PAIR] = exist[b] &
            (~exist[a] | (key[b*KEY_W+:KEY_W] > key[a*KEY_W+:KEY_W]));
      end
    end
  endgenerate

  always @(posedge clk) begin
    later_wins_reg <= later_wins;
  end

  // ===========================================================================
  // Win counts
  // ===========================================================================
  // The rank of a jet is the number of jets that beat it.
  reg [NJET*RANK_W-1:0] rank_reg;
  reg                   done_reg;

  generate
    for (a = 0; a < NJET; a = a + 1) begin : g_count
      wire    [  NJET-1:0] beaten_by;
      reg     [RANK_W-1:0] count;
      integer              n;

      for (b = 0; b < NJET; b = b + 1) begin : g_beaten
        if (b < a) begin : g_earlier
          localparam PAIR = b * (2 * NJET - b - 1) / 2 + (a - b - 1);
          assign beaten_by[b] = ~later_wins_reg[PAIR];
        end else if (b > a) begin : g_later
          localparam PAIR = a * (2 * NJET - a - 1) / 2 + (b - a - 1);
          assign beaten_by[b] = later_wins_reg[PAIR];
        end else begin : g_self
          assign beaten_by[b] = 1'b0;
        end
      end

      always @* begin
        count = {RANK_W{1'b0}};
        for (n = 0; n < NJET; n = n + 1) begin
          count = count + {{(RANK_W - 1) {1'b0}}, beaten_by[n]};
        end
      end

      always @(posedge clk) begin
        if (cmp_valid_reg) begin
          rank_reg[a*RANK_W+:RANK_W] <= count;
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Strobes
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_valid_reg <= 1'b0;
      done_reg      <= 1'b0;
    end else begin
      cmp_valid_reg <= start;
      done_reg      <= cmp_valid_reg;
    end
  end

  assign done = done_reg;
  assign rank = rank_reg;

endmodule
