// =============================================================================
// tq_pv_hist_fv.sv : formal harness for the histogram copy
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pv_hist_fv (
    input logic                              clk,
    input logic                              rst_n,
    input logic [`TQV_NLINK*`TQV_LANE_W-1:0] lanes,
    input logic                              copy
);

  localparam int NLINK = `TQV_NLINK;
  localparam int NBIN = `TQV_NBIN;
  localparam int HIST_W = `TQV_HIST_W;
  localparam int WT_W = `TQV_WT_W;
  localparam int BIN_W = `TQV_BIN_W;
  localparam int LANE_W = `TQV_LANE_W;

  logic [NBIN*HIST_W-1:0] search;

  tq_pv_hist dut (
      .clk   (clk),
      .rst_n (rst_n),
      .lanes (lanes),
      .copy  (copy),
      .search(search)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset on the first cycle, then free.  Lanes and copy strobes may come on
  // any cycle, and the lanes keep the ingress merge rule of at most one valid
  // lane per bin.
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  logic [NLINK-1:0]            valid;
  logic [NLINK-1:0][BIN_W-1:0] bin;
  logic [NLINK-1:0][ WT_W-1:0] weight;

  always_comb begin
    for (int i = 0; i < NLINK; i++) begin
      valid[i]  = lanes[i*LANE_W+`TQV_LANE_VALID];
      bin[i]    = lanes[i*LANE_W+WT_W+:BIN_W];
      weight[i] = lanes[i*LANE_W+:WT_W];
    end
    if (init) assume (!rst_n);
    for (int i = 0; i < NLINK; i++)
    for (int j = i + 1; j < NLINK; j++) assume (!(valid[i] && valid[j] && bin[i] == bin[j]));
  end

  // ===========================================================================
  // Reference bins
  // ===========================================================================
  // The reference adds every matching lane, and is kept modulo 2^HIST_W as
  // the bins are, so that any lane sequence is allowed.
  logic [HIST_W-1:0]             weights;
  logic [  NBIN-1:0][HIST_W-1:0] increment;
  logic [HIST_W-1:0]             increment_sum;
  logic [  NBIN-1:0][HIST_W-1:0] fill_ref_reg;
  logic [  NBIN-1:0][HIST_W-1:0] copy_ref_reg;
  logic [HIST_W-1:0]             copy_total;

  always_comb begin
    weights   = '0;
    increment = '0;
    for (int i = 0; i < NLINK; i++) begin
      if (valid[i]) begin
        weights = weights + HIST_W'(weight[i]);
        increment[bin[i]] = increment[bin[i]] + HIST_W'(weight[i]);
      end
    end
    increment_sum = '0;
    copy_total    = '0;
    for (int b = 0; b < NBIN; b++) begin
      increment_sum = increment_sum + increment[b];
      copy_total    = copy_total + copy_ref_reg[b];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_ref_reg <= '0;
      copy_ref_reg <= '0;
    end else if (copy) begin
      fill_ref_reg <= increment;
      copy_ref_reg <= fill_ref_reg;
    end else begin
      for (int b = 0; b < NBIN; b++) fill_ref_reg[b] <= fill_ref_reg[b] + increment[b];
    end
  end

  // ===========================================================================
  // Histogram sums
  // ===========================================================================
  logic [  NBIN-1:0][HIST_W-1:0] fill;
  logic [HIST_W-1:0]             search_sum;

  for (genvar b = 0; b < NBIN; b++) begin : g_bin
    assign fill[b] = dut.g_bin[b].fill_reg;
  end

  always_comb begin
    search_sum = '0;
    for (int b = 0; b < NBIN; b++) search_sum = search_sum + search[b*HIST_W+:HIST_W];
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // A running total of the lane weights, checked against the sum of the
  // bins, does not close under induction in smtbmc, because the step has to
  // regroup a sum of 22-bit adders.  The total is checked in two parts
  // instead: every lane weight of a cycle lands in exactly one reference
  // bin, and every bin of the search copy equals its reference bin.
  always_comb begin
    if (!init) begin
      // each cycle's lane weights are spread over the bins without loss
      assert (increment_sum == weights);

      // every increment in its own bin, across the copy and restart
      for (int b = 0; b < NBIN; b++) begin
        assert (search[b*HIST_W+:HIST_W] == copy_ref_reg[b]);
        assert (fill[b] == fill_ref_reg[b]);
      end

      // so the copy holds the total of the event's lanes
      assert (search_sum == copy_total);
    end
  end

  // reachability: a copy with lanes in flight, and two bins filled
  logic copied_reg;

  always_ff @(posedge clk) copied_reg <= rst_n && copy && weights != 0;

  always_comb begin
    if (!init && rst_n) begin
      cover (copied_reg && search_sum != 0);
      cover (valid == '1 && search[0+:HIST_W] != 0 && search[HIST_W+:HIST_W] != 0);
    end
  end

endmodule
