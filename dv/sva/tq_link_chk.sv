// =============================================================================
// tq_link_chk.sv : tq_link schedule and record assertions
// =============================================================================
`include "tq_defs.vh"

module tq_link_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    link_start,
    input logic [             2:0] link_region,
    input logic [   `TQ_TAG_W-1:0] link_tag,
    input logic [    `TQ_NTRK-1:0] rb_trk_valid,
    input logic [    `TQ_NHAD-1:0] rb_had_valid,
    input logic [     `TQ_NEM-1:0] rb_em_valid,
    input logic                    lk_valid,
    input logic [             2:0] lk_region,
    input logic [   `TQ_TAG_W-1:0] lk_tag,
    input logic [`TQ_CH_BUS_W-1:0] lk_ch,
    input logic [`TQ_NE_BUS_W-1:0] lk_ne
);

  localparam int LATENCY = `TQ_T_VTX_IN - `TQ_T_LINK_IN;
  localparam int COUNT_W = 4;

  // ---------------------------------------------------------------------------
  // Record flags
  // ---------------------------------------------------------------------------
  logic [`TQ_NTRK-1:0] ch_valid;
  logic [`TQ_NTRK-1:0] ch_ok;
  logic [ `TQ_NNE-1:0] ne_valid;
  logic [ `TQ_NNE-1:0] ne_ok;

  for (genvar t = 0; t < `TQ_NTRK; t++) begin : g_ch
    logic [`TQ_CH_W-1:0] rec;
    logic [`TQ_ID_W-1:0] id;
    assign rec = lk_ch[t*`TQ_CH_W+:`TQ_CH_W];
    assign id = rec[`TQ_CH_ID];
    assign ch_valid[t] = rec[`TQ_CH_VALID];
    assign ch_ok[t] = rec[`TQ_CH_VALID]
        ? (id == `TQ_ID_CH_HAD || id == `TQ_ID_ELECTRON || id == `TQ_ID_MUON) && !rec[`TQ_CH_VTX]
        : (rec == '0);
  end

  for (genvar n = 0; n < `TQ_NNE; n++) begin : g_ne
    logic [`TQ_NE_W-1:0] rec;
    assign rec = lk_ne[n*`TQ_NE_W+:`TQ_NE_W];
    assign ne_valid[n] = rec[`TQ_NE_VALID];
    assign ne_ok[n] = rec[`TQ_NE_VALID]
        ? (rec[`TQ_NE_ID] == ((n < `TQ_NHAD) ? `TQ_ID_NE_HAD : `TQ_ID_PHOTON))
          && (rec[`TQ_NE_PT] != '0) && (rec[`TQ_NE_WEIGHT] == '0)
        : (rec == '0);
  end

  // ---------------------------------------------------------------------------
  // Region spacing
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] since_start;
  logic               started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_start <= '0;
      started     <= 1'b0;
    end else if (link_start) begin
      since_start <= COUNT_W'(1);
      started     <= 1'b1;
    end else if (since_start != '1) begin
      since_start <= since_start + 1'b1;
    end
  end

  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_start && started |-> since_start >= COUNT_W'(`TQ_REGION_CYC));

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  a_result_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) link_start |-> ##LATENCY lk_valid);

  a_region_carried :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> lk_region == $past(
      link_region, LATENCY
  ) && lk_tag == $past(
      link_tag, LATENCY
  ));

  a_no_stray_result :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> $past(link_start, LATENCY));

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  a_charged_per_track :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> ch_valid == $past(
      rb_trk_valid, LATENCY
  ));

  a_charged_record :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> &ch_ok);

  a_neutral_record :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> &ne_ok);

  a_neutral_source :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> (ne_valid & ~{$past(
      rb_em_valid, LATENCY
  ), $past(
      rb_had_valid, LATENCY
  )}) == '0);

endmodule

bind tq_link tq_link_chk u_tq_link_chk (.*);
