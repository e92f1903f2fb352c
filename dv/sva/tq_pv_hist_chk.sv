// =============================================================================
// tq_pv_hist_chk.sv : bound assertions for tq_pv_hist
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pv_hist_chk (
    input logic                              clk,
    input logic                              rst_n,
    input logic [`TQV_NLINK*`TQV_LANE_W-1:0] lanes,
    input logic                              copy,
    input logic [ `TQV_NBIN*`TQV_HIST_W-1:0] search
);

  // verilog_format: off
  localparam int NLINK  = `TQV_NLINK;
  localparam int NBIN   = `TQV_NBIN;
  localparam int HIST_W = `TQV_HIST_W;
  localparam int WT_W   = `TQV_WT_W;
  localparam int LANE_W = `TQV_LANE_W;

  typedef logic [LANE_W-1:0] lane_t;

  function automatic logic [`TQV_BIN_W-1:0] bin_of(lane_t lane);
    return lane[`TQV_LANE_BIN];
  endfunction

  // Flops start random in simulation, so nothing is checked before the
  // first reset.
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  // ===========================================================================
  // Weight totals
  // ===========================================================================
  // Totals are kept modulo 2^HIST_W, as the bins are, so they stay exact for
  // any lane sequence.
  logic [HIST_W-1:0] weights;
  logic [HIST_W-1:0] search_sum;
  logic [HIST_W-1:0] fill_total_reg;
  logic [HIST_W-1:0] copy_total_reg;

  always_comb begin
    weights = '0;
    for (int i = 0; i < NLINK; i++)
      if (lanes[i*LANE_W+`TQV_LANE_VALID]) weights = weights + HIST_W'(lanes[i*LANE_W+:WT_W]);
    search_sum = '0;
    for (int b = 0; b < NBIN; b++) search_sum = search_sum + search[b*HIST_W+:HIST_W];
  end

  // the copy cycle's lanes open the next event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_total_reg <= '0;
      copy_total_reg <= '0;
    end else if (copy) begin
      fill_total_reg <= weights;
      copy_total_reg <= fill_total_reg;
    end else begin
      fill_total_reg <= fill_total_reg + weights;
    end
  end

  // ===========================================================================
  // Reference bins
  // ===========================================================================
  // every matching lane is added, so a second lane in one bin would show
  logic [NBIN*HIST_W-1:0] increment;
  logic [NBIN*HIST_W-1:0] fill_ref_reg;
  logic [NBIN*HIST_W-1:0] copy_ref_reg;

  always_comb begin
    increment = '0;
    for (int i = 0; i < NLINK; i++) begin
      for (int b = 0; b < NBIN; b++)
        if (lanes[i*LANE_W+`TQV_LANE_VALID] && int'(bin_of(lanes[i*LANE_W+:LANE_W])) == b)
          increment[b*HIST_W+:HIST_W] = increment[b*HIST_W+:HIST_W] + HIST_W'(lanes[i*LANE_W+:WT_W]);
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
      for (int b = 0; b < NBIN; b++)
        fill_ref_reg[b*HIST_W+:HIST_W] <= fill_ref_reg[b*HIST_W+:HIST_W] + increment[b*HIST_W+:HIST_W];
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  a_search_bins :
  assert property (@(posedge clk) disable iff (!armed)
      search == copy_ref_reg);

  a_search_total :
  assert property (@(posedge clk) disable iff (!armed)
      search_sum == copy_total_reg);

  a_search_holds :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      !copy |=> $stable(search));

  for (genvar i = 0; i < NLINK; i++) begin : g_lane
    for (genvar j = i + 1; j < NLINK; j++) begin : g_pair
      a_lane_bins_differ :
      assert property (@(posedge clk) disable iff (!armed)
          lanes[i*LANE_W+`TQV_LANE_VALID] && lanes[j*LANE_W+`TQV_LANE_VALID]
          |-> bin_of(lanes[i*LANE_W+:LANE_W]) != bin_of(lanes[j*LANE_W+:LANE_W]));
    end
  end

  c_copy_with_lane :
  cover property (@(posedge clk) disable iff (!armed)
      copy && weights != 0);
  // verilog_format: on

endmodule

bind tq_pv_hist tq_pv_hist_chk u_chk (.*);
