// =============================================================================
// tq_regbuf_list.v : pT-sorted fill list merging sorted lanes
// =============================================================================
`include "tq_defs.vh"

module tq_regbuf_list #(
    parameter DEPTH = 22,
    parameter LANES = 3,
    parameter WIDTH = 45
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   restart,
    input  wire [LANES*WIDTH-1:0] lane,
    input  wire [      LANES-1:0] lane_valid,
    output wire [DEPTH*WIDTH-1:0] list,
    output wire [      DEPTH-1:0] list_valid
);

  // pT sits in the low bits of every record
  localparam PT_W = `TQ_PT_W;

  reg  [DEPTH*WIDTH-1:0] entry_reg;
  reg  [      DEPTH-1:0] entry_valid_reg;

  // ===========================================================================
  // Lane compares
  // ===========================================================================
  // beaten[i*LANES+k] is set when lane k has a strictly higher pT than entry i,
  // so an entry keeps its place against a lane of equal pT.
  wire [      DEPTH-1:0] held;
  wire [DEPTH*LANES-1:0] beaten;

  assign held = entry_valid_reg & {DEPTH{~restart}};

  genvar i;
  genvar k;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_cmp
      for (k = 0; k < LANES; k = k + 1) begin : g_lane
        assign beaten[i*LANES+k] = held[i] & lane_valid[k] &
            (lane[k*WIDTH+:PT_W] > entry_reg[i*WIDTH+:PT_W]);
      end
    end
  endgenerate

  // ===========================================================================
  // Merge
  // ===========================================================================
  // Lanes are sorted, so beaten is a thermometer code per entry and the count
  // of lanes ahead of entry i is the shift it takes.  New slot n takes old
  // entry n-m when exactly m lanes beat it, or lane k when exactly n-k held
  // entries stay ahead of that lane.
  reg     [DEPTH*WIDTH-1:0] entry_next;
  reg     [      DEPTH-1:0] entry_valid_next;
  reg                       take;
  integer                   n;
  integer                   m;
  integer                   src;

  always @* begin
    entry_next       = {DEPTH * WIDTH{1'b0}};
    entry_valid_next = {DEPTH{1'b0}};
    take             = 1'b0;
    src              = 0;
    for (n = 0; n < DEPTH; n = n + 1) begin
      // shifted entries
      for (m = 0; m <= LANES; m = m + 1) begin
        src = n - m;
        if (src >= 0) begin
          take = held[src];
          if (m > 0) take = take & beaten[src*LANES+m-1];
          if (m < LANES) take = take & ~beaten[src*LANES+m];
          if (take) begin
            entry_next[n*WIDTH+:WIDTH] = entry_next[n*WIDTH+:WIDTH] | entry_reg[src*WIDTH+:WIDTH];
          end
          entry_valid_next[n] = entry_valid_next[n] | take;
        end
      end

      // inserted lanes
      for (m = 0; m < LANES; m = m + 1) begin
        src = n - m;
        if (src >= 0) begin
          take = lane_valid[m] & (~held[src] | beaten[src*LANES+m]);
          if (src > 0) take = take & held[src-1] & ~beaten[(src-1)*LANES+m];
          if (take) begin
            entry_next[n*WIDTH+:WIDTH] = entry_next[n*WIDTH+:WIDTH] | lane[m*WIDTH+:WIDTH];
          end
          entry_valid_next[n] = entry_valid_next[n] | take;
        end
      end
    end
  end

  // ===========================================================================
  // Entry registers
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= {DEPTH{1'b0}};
    end else begin
      entry_valid_reg <= entry_valid_next;
    end
  end

  always @(posedge clk) begin
    entry_reg <= entry_next;
  end

  assign list       = entry_reg;
  assign list_valid = entry_valid_reg;

endmodule
