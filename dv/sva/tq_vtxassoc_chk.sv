// =============================================================================
// tq_vtxassoc_chk.sv : tq_vtxassoc assertions
// =============================================================================
`include "tq_defs.vh"

module tq_vtxassoc_chk #(
    parameter NSLOT = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    vtx_freeze,
    input logic                    vtx_start,
    input logic [`TQ_REGION_W-1:0] vtx_region,
    input logic [   `TQ_TAG_W-1:0] vtx_tag,
    input logic                    vtx_rel,
    input logic [`TQ_REGION_W-1:0] vtx_rel_region,
    input logic [   `TQ_TAG_W-1:0] vtx_rel_tag,
    input logic [`TQ_CH_BUS_W-1:0] lk_ch,
    input logic [`TQ_NE_BUS_W-1:0] lk_ne,
    input logic                    va_valid,
    input logic [   `TQ_TAG_W-1:0] va_tag,
    input logic [   `TQ_TAG_W-1:0] va_vtx_tag,
    input logic                    vtx_frz_valid,
    input logic                    vtx_stat_late,
    input logic                    vtx_stat_unmatched,
    input logic                    vtx_stat_dup,
    input logic [       NSLOT-1:0] opening,
    input logic [       NSLOT-1:0] store,
    input logic [       NSLOT-1:0] freezing,
    input logic [       NSLOT-1:0] tab_valid_reg
);

  localparam int HOLD = `TQ_T_VTX_REL - `TQ_T_VTX_IN;
  localparam int VA_LAT = `TQ_T_PUPPI_IN - `TQ_T_VTX_IN;

  // tq_link holds a region for one region period, so the release must fall
  // inside it
  initial begin
    assert (HOLD >= 1 && HOLD < `TQ_REGION_CYC);
    assert (`TQ_T_VTX_FREEZE > `TQ_T_VTX_LAST + 1);
  end

  logic [VA_LAT-1:0] start_hist_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) start_hist_reg <= '0;
    else start_hist_reg <= {start_hist_reg[VA_LAT-2:0], vtx_start};
  end

  // -------------------------------------------------------------------------
  // Region path
  // -------------------------------------------------------------------------
  a_va_latency :
  assert property (@(posedge clk) disable iff (!rst_n) va_valid == start_hist_reg[VA_LAT-1]);

  a_release_matches_start :
  assert property (@(posedge clk) disable iff (!rst_n) vtx_rel |-> $past(
      vtx_start, HOLD
  ) && $past(
      vtx_region, HOLD
  ) == vtx_rel_region && $past(
      vtx_tag, HOLD
  ) == vtx_rel_tag);

  // the records are read from tq_link on vtx_rel, so it must still show the
  // region of vtx_start
  a_records_held :
  assert property (@(posedge clk) disable iff (!rst_n) vtx_rel |-> lk_ch == $past(
      lk_ch, HOLD
  ) && lk_ne == $past(
      lk_ne, HOLD
  ));

  a_release_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) vtx_rel |-> tab_valid_reg[vtx_rel_tag[0]]);

  a_vertex_tag :
  assert property (@(posedge clk) disable iff (!rst_n) va_valid |-> va_vtx_tag == va_tag);

  // -------------------------------------------------------------------------
  // Slots and table
  // -------------------------------------------------------------------------
  a_frz_latency :
  assert property (@(posedge clk) disable iff (!rst_n) vtx_frz_valid == $past(vtx_freeze));

  a_no_store_on_freeze :
  assert property (@(posedge clk) disable iff (!rst_n) (store & freezing) == '0);

  a_one_store :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(store));

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {vtx_stat_late, vtx_stat_unmatched, vtx_stat_dup}
  ));

  a_open_freeze_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (opening & freezing) == '0);

endmodule

bind tq_vtxassoc tq_vtxassoc_chk u_chk (.*);
