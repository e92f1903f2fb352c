// =============================================================================
// tq_ctrl_chk.sv : bound assertions for tq_ctrl
// =============================================================================
`include "tq_defs.vh"

module tq_ctrl_chk (
    input logic                    clk,
    input logic                    aresetn,
    input logic                    presetn,
    input logic                    dp_rst_n,
    input logic                    psel,
    input logic                    penable,
    input logic                    pready,
    input logic                    pslverr,
    input logic                    snapshot,
    input logic                    epoch,
    input logic [   `TQ_CFG_W-1:0] cfg_bank0,
    input logic [   `TQ_CFG_W-1:0] cfg_bank1,
    input logic                    ing_hdr,
    input logic [   `TQ_TAG_W-1:0] ing_tag,
    input logic                    rb_rd,
    input logic [`TQ_REGION_W-1:0] rb_rd_region,
    input logic [   `TQ_TAG_W-1:0] rb_rd_tag,
    input logic                    link_start,
    input logic [`TQ_REGION_W-1:0] link_region,
    input logic [   `TQ_TAG_W-1:0] link_tag,
    input logic                    vtx_freeze,
    input logic [   `TQ_TAG_W-1:0] vtx_freeze_tag,
    input logic                    vtx_start,
    input logic [`TQ_REGION_W-1:0] vtx_region,
    input logic [   `TQ_TAG_W-1:0] vtx_tag,
    input logic                    vtx_rel,
    input logic [`TQ_REGION_W-1:0] vtx_rel_region,
    input logic [   `TQ_TAG_W-1:0] vtx_rel_tag,
    input logic                    puppi_start,
    input logic [`TQ_REGION_W-1:0] puppi_region,
    input logic [   `TQ_TAG_W-1:0] puppi_tag,
    input logic                    out_start,
    input logic [`TQ_REGION_W-1:0] out_region,
    input logic [   `TQ_TAG_W-1:0] out_tag,
    input logic                    out_hdr_valid
);

  // verilog_format: off
  localparam logic [`TQ_REGION_W-1:0] LAST_REGION = `TQ_REGION_W'(`TQ_NREG - 1);

  // the schedule checks look back up to one output latency
  /* verilator lint_off TICKCOUNT */

  // Simulation starts from random state, so nothing is checked before both
  // resets have been seen together.
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!aresetn && !presetn) armed <= 1'b1;

  // ===========================================================================
  // APB
  // ===========================================================================
  a_pready_in_reset :
  assert property (@(posedge clk) disable iff (!armed) !presetn |-> !pready);

  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!armed || !presetn)
      psel && penable && !pready |=> pready);

  a_no_early_ready :
  assert property (@(posedge clk) disable iff (!armed)
      pready |-> psel && penable && $past(psel && penable && !pready));

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!armed) pslverr |-> pready);

  // ===========================================================================
  // Configuration banks
  // ===========================================================================
  a_bank_on_snapshot :
  assert property (@(posedge clk) disable iff (!armed)
      (cfg_bank0 != $past(cfg_bank0) || cfg_bank1 != $past(cfg_bank1))
      |-> $past(snapshot) || $past(!aresetn && !presetn));

  a_bank_in_use_kept :
  assert property (@(posedge clk) disable iff (!armed)
      $past(aresetn || presetn)
      |-> ($past(epoch) ? cfg_bank1 == $past(cfg_bank1) : cfg_bank0 == $past(cfg_bank0)));

  a_epoch_on_snapshot :
  assert property (@(posedge clk) disable iff (!armed)
      epoch != $past(epoch) |-> $past(snapshot) || $past(!aresetn && !presetn));

  a_snapshot_on_header :
  assert property (@(posedge clk) disable iff (!armed) snapshot |-> ing_hdr && dp_rst_n);

  // ===========================================================================
  // Schedule
  // ===========================================================================
  a_hdr_period :
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n)
      ing_hdr |=> !ing_hdr [* `TQ_FRAME - 1] ##1 ing_hdr);

  a_hdr_next_tag :
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n)
      ing_hdr |-> ##(`TQ_FRAME) ing_tag[`TQ_TAG_EV] == $past(ing_tag[`TQ_TAG_EV], `TQ_FRAME) + 1'b1);

  a_strobe_in_run :
  assert property (@(posedge clk) disable iff (!armed)
      rb_rd || link_start || vtx_freeze || vtx_start || vtx_rel || puppi_start || out_start
      || out_hdr_valid || ing_hdr |-> dp_rst_n);

  // A region strobe repeats every 8 cycles with the next region and the same
  // tag, and region 0 of the next event follows region 5.
`define TQ_CTRL_CHK_STROBE(NAME, STB, REGION, TAG, TIME)                        \
  a_``NAME``_first :                                                          \
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n)           \
      ing_hdr |-> ##(TIME - `TQ_T_ING_HDR)                                    \
      (STB && REGION == 0 && TAG == $past(ing_tag, TIME - `TQ_T_ING_HDR)));   \
  a_``NAME``_gap :                                                            \
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n)           \
      STB |=> !STB [* `TQ_REGION_CYC - 1]);                                   \
  a_``NAME``_region :                                                         \
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n)           \
      STB && REGION < LAST_REGION |-> ##(`TQ_REGION_CYC)                        \
      (STB && REGION == $past(REGION, `TQ_REGION_CYC) + 1'b1                  \
       && TAG == $past(TAG, `TQ_REGION_CYC)));                                \
  a_``NAME``_event :                                                          \
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n)           \
      STB && REGION == LAST_REGION |-> ##(`TQ_REGION_CYC) (STB && REGION == 0)); \
  a_``NAME``_range :                                                          \
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n)           \
      STB |-> REGION <= LAST_REGION);

  `TQ_CTRL_CHK_STROBE(rb_rd, rb_rd, rb_rd_region, rb_rd_tag, `TQ_T_RB_RD)
  `TQ_CTRL_CHK_STROBE(link, link_start, link_region, link_tag, `TQ_T_LINK_IN)
  `TQ_CTRL_CHK_STROBE(vtx_start, vtx_start, vtx_region, vtx_tag, `TQ_T_VTX_IN)
  `TQ_CTRL_CHK_STROBE(vtx_rel, vtx_rel, vtx_rel_region, vtx_rel_tag, `TQ_T_VTX_REL)
  `TQ_CTRL_CHK_STROBE(puppi, puppi_start, puppi_region, puppi_tag, `TQ_T_PUPPI_IN)
  `TQ_CTRL_CHK_STROBE(out, out_start, out_region, out_tag, `TQ_T_OUT_IN)

`undef TQ_CTRL_CHK_STROBE

  a_freeze_first :
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n)
      ing_hdr |-> ##(`TQ_T_VTX_FREEZE - `TQ_T_ING_HDR)
      (vtx_freeze && vtx_freeze_tag == $past(ing_tag, `TQ_T_VTX_FREEZE - `TQ_T_ING_HDR)));

  a_freeze_period :
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n)
      vtx_freeze |=> !vtx_freeze [* `TQ_FRAME - 1] ##1 vtx_freeze);

  a_out_hdr_first :
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n)
      ing_hdr |-> ##(`TQ_T_OUT_HDR_REQ - `TQ_T_ING_HDR) out_hdr_valid);

  a_out_hdr_period :
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n)
      out_hdr_valid |=> !out_hdr_valid [* `TQ_FRAME - 1] ##1 out_hdr_valid);

  /* verilator lint_on TICKCOUNT */
  // verilog_format: on

endmodule

bind tq_ctrl tq_ctrl_chk u_chk (
    .clk           (clk),
    .aresetn       (aresetn),
    .presetn       (presetn),
    .dp_rst_n      (dp_rst_n),
    .psel          (psel),
    .penable       (penable),
    .pready        (pready),
    .pslverr       (pslverr),
    .snapshot      (snapshot),
    .epoch         (epoch),
    .cfg_bank0     (cfg_bank0),
    .cfg_bank1     (cfg_bank1),
    .ing_hdr       (ing_hdr),
    .ing_tag       (ing_tag),
    .rb_rd         (rb_rd),
    .rb_rd_region  (rb_rd_region),
    .rb_rd_tag     (rb_rd_tag),
    .link_start    (link_start),
    .link_region   (link_region),
    .link_tag      (link_tag),
    .vtx_freeze    (vtx_freeze),
    .vtx_freeze_tag(vtx_freeze_tag),
    .vtx_start     (vtx_start),
    .vtx_region    (vtx_region),
    .vtx_tag       (vtx_tag),
    .vtx_rel       (vtx_rel),
    .vtx_rel_region(vtx_rel_region),
    .vtx_rel_tag   (vtx_rel_tag),
    .puppi_start   (puppi_start),
    .puppi_region  (puppi_region),
    .puppi_tag     (puppi_tag),
    .out_start     (out_start),
    .out_region    (out_region),
    .out_tag       (out_tag),
    .out_hdr_valid (out_hdr_valid)
);
