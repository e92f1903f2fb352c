// =============================================================================
// tq_puppi_chk.sv : bound assertions for tq_puppi
// =============================================================================
`include "tq_defs.vh"

module tq_puppi_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    puppi_start,
    input logic [             2:0] puppi_region,
    input logic [   `TQ_TAG_W-1:0] puppi_tag,
    input logic [`TQ_CH_BUS_W-1:0] va_ch,
    input logic [`TQ_NE_BUS_W-1:0] va_ne,
    input logic                    pp_valid,
    input logic [             2:0] pp_region,
    input logic [   `TQ_TAG_W-1:0] pp_tag,
    input logic [`TQ_CH_BUS_W-1:0] pp_ch,
    input logic [`TQ_NE_BUS_W-1:0] pp_ne
);

  localparam int LATENCY = `TQ_T_OUT_IN - `TQ_T_PUPPI_IN;
  localparam int SPACING = `TQ_REGION_CYC;
  localparam int NE_W = `TQ_NE_W;
  localparam int ID_W = 3 + `TQ_TAG_W;

  // every neutral field except pT and weight
  function automatic logic [NE_W-1:0] keep_mask();
    logic [NE_W-1:0] mask = '1;
    mask[`TQ_NE_PT]     = '0;
    mask[`TQ_NE_WEIGHT] = '0;
    return mask;
  endfunction

  localparam logic [NE_W-1:0] KEEP = keep_mask();

  // ===========================================================================
  // Input history
  // ===========================================================================
  // Entry k holds the inputs of k + 1 cycles ago.
  logic        [     LATENCY-1:0] start_hist;
  logic        [        ID_W-1:0] id_hist    [LATENCY];
  logic        [`TQ_CH_BUS_W-1:0] ch_hist    [LATENCY];
  logic        [`TQ_NE_BUS_W-1:0] ne_hist    [LATENCY];
  int unsigned                    live;

  always_ff @(posedge clk) begin
    start_hist <= {start_hist[LATENCY-2:0], puppi_start};
    id_hist[0] <= {puppi_tag, puppi_region};
    ch_hist[0] <= va_ch;
    ne_hist[0] <= va_ne;
    for (int k = 1; k < LATENCY; k++) begin
      id_hist[k] <= id_hist[k-1];
      ch_hist[k] <= ch_hist[k-1];
      ne_hist[k] <= ne_hist[k-1];
    end
  end

  // cycles since rst_n was last low
  always_ff @(posedge clk) begin
    if (!rst_n) live <= 0;
    else if (live < 2 * LATENCY) live <= live + 1;
  end

  wire origin = start_hist[LATENCY-1] && live >= LATENCY;

  // ===========================================================================
  // Schedule
  // ===========================================================================
  a_valid_time :
  assert property (@(posedge clk) disable iff (!rst_n) pp_valid == origin);

  a_region_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      pp_valid |-> {pp_tag, pp_region} == id_hist[LATENCY-1]);

  for (genvar k = 0; k < SPACING - 1; k++) begin : g_spacing
    a_start_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
        puppi_start && live > k |-> !start_hist[k]);
  end

  // ===========================================================================
  // Records
  // ===========================================================================
  a_charged_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) pp_valid |-> pp_ch == ch_hist[LATENCY-1]);

  for (genvar n = 0; n < `TQ_NNE; n++) begin : g_neutral
    wire [NE_W-1:0] out_rec = pp_ne[n*NE_W+:NE_W];
    wire [NE_W-1:0] in_rec = ne_hist[LATENCY-1][n*NE_W+:NE_W];
    wire            valid = in_rec[`TQ_NE_VALID];

    a_invalid_unchanged :
    assert property (@(posedge clk) disable iff (!rst_n) pp_valid && !valid |-> out_rec == in_rec);

    a_position_unchanged :
    assert property (@(posedge clk) disable iff (!rst_n)
        pp_valid |-> (out_rec & KEEP) == (in_rec & KEEP));

    a_zero_weight :
    assert property (@(posedge clk) disable iff (!rst_n)
        pp_valid && valid && out_rec[`TQ_NE_WEIGHT] == '0 |-> out_rec[`TQ_NE_PT] == '0);

    a_pt_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        pp_valid && valid |-> out_rec[`TQ_NE_PT] <= in_rec[`TQ_NE_PT]);
  end

endmodule

bind tq_puppi tq_puppi_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .puppi_start (puppi_start),
    .puppi_region(puppi_region),
    .puppi_tag   (puppi_tag),
    .va_ch       (va_ch),
    .va_ne       (va_ne),
    .pp_valid    (pp_valid),
    .pp_region   (pp_region),
    .pp_tag      (pp_tag),
    .pp_ch       (pp_ch),
    .pp_ne       (pp_ne)
);
