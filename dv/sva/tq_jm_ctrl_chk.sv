// =============================================================================
// tq_jm_ctrl_chk.sv : bound assertions for tq_jm_ctrl
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_ctrl_chk #(
    parameter CNT_W = 32
) (
    input logic                         clk,
    input logic                         aresetn,
    input logic                         presetn,
    input logic                         dp_rst_n,
    input logic                         psel,
    input logic                         penable,
    input logic                         pwrite,
    input logic [                 31:0] prdata,
    input logic                         pready,
    input logic                         pslverr,
    input logic                         ing_active,
    input logic [                  5:0] ing_beat,
    input logic                         hdr,
    input logic [       `TQJ_TAG_W-1:0] tag_now,
    input logic                         snapshot,
    input logic                         epoch,
    input logic [       `TQJ_CFG_W-1:0] cfg_bank0,
    input logic [       `TQJ_CFG_W-1:0] cfg_bank1,
    input logic                         met_start,
    input logic                         cone_load,
    input logic                         cone_load_sel,
    input logic [       `TQJ_TAG_W-1:0] cone_load_tag,
    input logic                         os_rank,
    input logic                         os_rank_sel,
    // only the event number and epoch of the header fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [     `TQJ_HINFO_W-1:0] os_hinfo,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         stat_take,
    input logic [`TQJ_NCOUNT*CNT_W-1:0] counts,
    input logic [      `TQJ_NCOUNT-1:0] count_clear,
    input logic                         clear_all
);

  // verilog_format: off
  localparam int D_MET = `TQJ_T_MET_START - `TQJ_T_ING_HDR;
  localparam int D_LOAD = `TQJ_T_LOAD - `TQJ_T_ING_HDR;
  localparam int D_RANK = `TQJ_T_RANK - `TQJ_T_ING_HDR;
  localparam int D_TAKE = `TQJ_LATENCY - `TQJ_T_ING_HDR;
  localparam logic [5:0] LAST_BEAT = 6'(`TQJ_FRAME - 1);
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  // the schedule checks look back up to one output latency
  /* verilator lint_off TICKCOUNT */

  // Simulation starts from random state, so nothing is checked before both
  // resets have been seen together.
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!aresetn && !presetn) armed <= 1'b1;

  // Cycles in a row with the datapath out of reset, up to the previous one
  logic [7:0] run_reg;
  initial run_reg = 8'd0;
  always @(posedge clk) run_reg <= !dp_rst_n ? 8'd0 : (run_reg == 8'hff) ? run_reg : run_reg + 8'd1;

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

  a_prdata_idle :
  assert property (@(posedge clk) disable iff (!armed) !(pready && !pwrite) |-> prdata == '0);

  // ===========================================================================
  // Frame
  // ===========================================================================
  a_hdr_in_run :
  assert property (@(posedge clk) disable iff (!armed)
      hdr |-> dp_rst_n && ing_active && ing_beat == '0);

  a_hdr_period :
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n)
      hdr |=> !hdr [* `TQJ_FRAME - 1] ##1 hdr);

  a_hdr_next_event :
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n)
      hdr |-> ##(`TQJ_FRAME) tag_now[`TQJ_TAG_EV] == $past(tag_now[`TQJ_TAG_EV], `TQJ_FRAME) + 1'b1);

  a_beat_step :
  assert property (@(posedge clk) disable iff (!armed)
      ing_active && $past(ing_active) && !hdr |-> ing_beat == $past(ing_beat) + 1'b1);

  a_beat_range :
  assert property (@(posedge clk) disable iff (!armed) ing_active |-> ing_beat <= LAST_BEAT);

  // ===========================================================================
  // Schedule
  // ===========================================================================
  // Each strobe follows an aligned header at its fixed offset with that
  // event's tag, and is never issued without one.
  a_met_after_hdr :
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n) hdr |-> ##(D_MET) met_start);

  a_met_only :
  assert property (@(posedge clk) disable iff (!armed)
      met_start |-> $past(hdr, D_MET) && run_reg >= 8'(D_MET));

  a_load_after_hdr :
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n)
      hdr |-> ##(D_LOAD) (cone_load && cone_load_tag == $past(tag_now, D_LOAD)
                          && cone_load_sel == $past(tag_now[0], D_LOAD)));

  a_load_only :
  assert property (@(posedge clk) disable iff (!armed)
      cone_load |-> $past(hdr, D_LOAD) && run_reg >= 8'(D_LOAD));

  a_rank_after_hdr :
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n)
      hdr |-> ##(D_RANK) (os_rank && os_rank_sel == $past(tag_now[0], D_RANK)
                          && os_hinfo[`TQJ_HINFO_EVNUM] % 256 == 32'($past(tag_now[`TQJ_TAG_EV], D_RANK))
                          && os_hinfo[`TQJ_HINFO_EPOCH] == $past(tag_now[`TQJ_TAG_EPOCH], D_RANK)));

  a_rank_only :
  assert property (@(posedge clk) disable iff (!armed)
      os_rank |-> $past(hdr, D_RANK) && run_reg >= 8'(D_RANK));

  a_take_after_hdr :
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n) hdr |-> ##(D_TAKE) stat_take);

  a_take_only :
  assert property (@(posedge clk) disable iff (!armed)
      stat_take |-> $past(hdr, D_TAKE) && run_reg >= 8'(D_TAKE));

  // ===========================================================================
  // Epoch and banks
  // ===========================================================================
  a_snapshot_on_hdr :
  assert property (@(posedge clk) disable iff (!armed) snapshot |-> hdr);

  a_epoch_on_snapshot :
  assert property (@(posedge clk) disable iff (!armed)
      epoch != $past(epoch) |-> $past(snapshot) || $past(!aresetn && !presetn));

  // the epoch register holds the newest event's epoch from its cycle 2 on
  a_one_epoch_per_event :
  assert property (@(posedge clk) disable iff (!armed)
      hdr && (aresetn || presetn) |=> epoch == $past(tag_now[`TQJ_TAG_EPOCH]));

  a_bank_on_snapshot :
  assert property (@(posedge clk) disable iff (!armed)
      cfg_bank0 != $past(cfg_bank0) || cfg_bank1 != $past(cfg_bank1)
      |-> $past(snapshot) || $past(!aresetn && !presetn));

  a_bank_in_use_kept :
  assert property (@(posedge clk) disable iff (!armed)
      $past(aresetn || presetn)
      |-> ($past(epoch) ? cfg_bank1 == $past(cfg_bank1) : cfg_bank0 == $past(cfg_bank0)));

  // An event reads its bank from cycle 2 to cycle L_J - 6, so the bank of its
  // epoch must hold over that span.
  logic [7:0] left_reg[2];
  initial left_reg = '{8'd0, 8'd0};

  always @(posedge clk) begin
    for (int e = 0; e < 2; e++) begin
      if (!dp_rst_n) left_reg[e] <= 8'd0;
      else if (hdr && tag_now[`TQJ_TAG_EPOCH] == 1'(e)) left_reg[e] <= 8'(D_RANK - 1);
      else if (left_reg[e] != 8'd0) left_reg[e] <= left_reg[e] - 8'd1;
    end
  end

  a_bank0_held_in_flight :
  assert property (@(posedge clk) disable iff (!armed)
      left_reg[0] != 8'd0 && (aresetn || presetn) |=> cfg_bank0 == $past(cfg_bank0));

  a_bank1_held_in_flight :
  assert property (@(posedge clk) disable iff (!armed)
      left_reg[1] != 8'd0 && (aresetn || presetn) |=> cfg_bank1 == $past(cfg_bank1));

  // ===========================================================================
  // Status counters
  // ===========================================================================
  // Properties name the ports directly, because nets declared inside the
  // generate loop were sampled after the clock edge in Verilator 5.052.
  logic [`TQJ_NCOUNT*CNT_W-1:0] counts_reg;

  always @(posedge clk) counts_reg <= counts;

  genvar i;
  generate
    for (i = 0; i < `TQJ_NCOUNT; i++) begin : g_count
      a_saturate :
      assert property (@(posedge clk) disable iff (!armed)
          presetn && !(count_clear[i] || clear_all) && counts[i*CNT_W+:CNT_W] == CNT_MAX
          |=> counts[i*CNT_W+:CNT_W] == CNT_MAX);

      a_no_wrap :
      assert property (@(posedge clk) disable iff (!armed)
          presetn && !(count_clear[i] || clear_all)
          |=> counts[i*CNT_W+:CNT_W] == counts_reg[i*CNT_W+:CNT_W]
              || counts[i*CNT_W+:CNT_W] == counts_reg[i*CNT_W+:CNT_W] + CNT_W'(1));

      a_clear_to_step :
      assert property (@(posedge clk) disable iff (!armed)
          presetn && (count_clear[i] || clear_all) |=> counts[i*CNT_W+:CNT_W] <= CNT_W'(1));
    end
  endgenerate

  // ===========================================================================
  // Cover
  // ===========================================================================
  c_snapshot : cover property (@(posedge clk) disable iff (!armed) snapshot);
  c_rank : cover property (@(posedge clk) disable iff (!armed) os_rank);

  /* verilator lint_on TICKCOUNT */
  // verilog_format: on

endmodule

bind tq_jm_ctrl tq_jm_ctrl_chk u_chk (
    .clk          (clk),
    .aresetn      (aresetn),
    .presetn      (presetn),
    .dp_rst_n     (dp_rst_n),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .ing_active   (ing_active),
    .ing_beat     (ing_beat),
    .hdr          (hdr),
    .tag_now      (tag_now),
    .snapshot     (snapshot),
    .epoch        (epoch),
    .cfg_bank0    (cfg_bank0),
    .cfg_bank1    (cfg_bank1),
    .met_start    (met_start),
    .cone_load    (cone_load),
    .cone_load_sel(cone_load_sel),
    .cone_load_tag(cone_load_tag),
    .os_rank      (os_rank),
    .os_rank_sel  (os_rank_sel),
    .os_hinfo     (os_hinfo),
    .stat_take    (stat_take),
    .counts       (counts),
    .count_clear  (count_clear),
    .clear_all    (clear_all)
);
