// =============================================================================
// tq_pv_peak_fetch.v : peak window bins from the search copy
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pv_peak_fetch (
    input  wire                                 clk,
    input  wire [(`TQV_NBIN-1)*`TQV_HIST_W-1:0] upper,
    input  wire [               `TQV_BIN_W-1:0] bin,
    input  wire [                          1:0] span,
    output wire [            3*`TQV_HIST_W-1:0] peak_bins
);

  localparam NBIN = `TQV_NBIN;
  localparam HIST_W = `TQV_HIST_W;
  localparam LEVELS = `TQV_BIN_W;

  // ===========================================================================
  // Bins p + 1 to p + 3
  // ===========================================================================
  // Bin p has weight zero in N, so only bins 1 and up are brought in. Each
  // offset k has its own mux tree on the search copy shifted down by k, with
  // zeros past the last bin, so the index needs no adder.
  reg [3*HIST_W-1:0] bins_reg;

  genvar k;
  genvar l;
  genvar j;
  generate
    for (k = 1; k <= 3; k = k + 1) begin : g_offset
      wire [NBIN*HIST_W-1:0] shifted;

      for (j = 0; j < NBIN; j = j + 1) begin : g_shift
        if (j + k < NBIN) begin : g_inside
          assign shifted[j*HIST_W+:HIST_W] = upper[(j+k-1)*HIST_W+:HIST_W];
        end else begin : g_edge
          assign shifted[j*HIST_W+:HIST_W] = {HIST_W{1'b0}};
        end
      end

      for (l = 1; l <= LEVELS; l = l + 1) begin : g_level
        localparam COUNT = NBIN >> l;
        wire [2*COUNT*HIST_W-1:0] below;
        wire [  COUNT*HIST_W-1:0] level;

        if (l == 1) begin : g_first
          assign below = shifted;
        end else begin : g_next
          assign below = g_level[l-1].level;
        end

        for (j = 0; j < COUNT; j = j + 1) begin : g_node
          assign level[j*HIST_W+:HIST_W] = bin[l-1] ? below[(2*j+1)*HIST_W+:HIST_W] :
              below[2*j*HIST_W+:HIST_W];
        end
      end

      // bins past the window count nothing
      always @(posedge clk) begin
        if (span >= k) begin
          bins_reg[(k-1)*HIST_W+:HIST_W] <= g_level[LEVELS].level;
        end else begin
          bins_reg[(k-1)*HIST_W+:HIST_W] <= {HIST_W{1'b0}};
        end
      end
    end
  endgenerate

  assign peak_bins = bins_reg;

endmodule
