// =============================================================================
// tq_pv_ctrl_chk.sv : bound assertions for tq_pv_ctrl
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pv_ctrl_chk #(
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
    input logic                         frame_on,
    input logic [                  5:0] frame_cycle,
    input logic                         frame_epoch,
    input logic [        `TQV_BX_W-1:0] exp_bx,
    input logic                         exp_orbit,
    input logic                         hdr_now,
    input logic [       `TQV_TAG_W-1:0] tag_now,
    input logic                         snapshot,
    input logic                         commit,
    input logic                         epoch,
    input logic [       `TQV_CFG_W-1:0] cfg_bank0,
    input logic [       `TQV_CFG_W-1:0] cfg_bank1,
    input logic                         hist_copy,
    input logic [       `TQV_TAG_W-1:0] copy_tag,
    input logic                         peak_start,
    input logic [       `TQV_TAG_W-1:0] peak_tag,
    input logic [       `TQV_NLINK-1:0] stat_align_err,
    input logic [       `TQV_NLINK-1:0] stat_proto_err,
    input logic [   `TQV_SEL_CNT_W-1:0] stat_sel_count,
    input logic                         stat_no_vtx,
    input logic                         stat_vtx_sent,
    input logic [`TQV_NCOUNT*CNT_W-1:0] counts,
    input logic [      `TQV_NCOUNT-1:0] sticky,
    input logic [      `TQV_NCOUNT-1:0] count_clear,
    input logic [      `TQV_NCOUNT-1:0] sticky_clear,
    input logic                         clear_all
);

  // verilog_format: off
  localparam int D_COPY = `TQV_T_COPY - `TQV_T_ING_HDR;
  localparam int D_PEAK = `TQV_T_PEAK - `TQV_T_ING_HDR;
  localparam int D_USE = `TQV_LATENCY - `TQV_T_ING_HDR;
  localparam int NCOUNT = `TQV_NCOUNT;
  localparam logic [5:0] LAST_CYCLE = 6'(`TQV_FRAME - 1);
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  // the schedule checks look back up to one latency
  /* verilator lint_off TICKCOUNT */

  // Simulation starts from random state, so nothing is checked before both
  // resets have been seen together.
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!aresetn && !presetn) armed <= 1'b1;

  // cycles in a row with the datapath out of reset, up to the previous one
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
  a_hdr_in_frame :
  assert property (@(posedge clk) disable iff (!armed)
      hdr_now |-> dp_rst_n && frame_on && frame_cycle == '0);

  a_frame_zero_is_hdr :
  assert property (@(posedge clk) disable iff (!armed)
      frame_on && frame_cycle == '0 |-> hdr_now);

  a_hdr_period :
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n)
      hdr_now |=> !hdr_now [* `TQV_FRAME - 1] ##1 hdr_now);

  a_frame_step :
  assert property (@(posedge clk) disable iff (!armed)
      frame_on && $past(frame_on) && !hdr_now |-> frame_cycle == $past(frame_cycle) + 1'b1);

  a_frame_range :
  assert property (@(posedge clk) disable iff (!armed) frame_on |-> frame_cycle <= LAST_CYCLE);

  a_frame_held :
  assert property (@(posedge clk) disable iff (!armed) frame_on |=> frame_on || !dp_rst_n);

  // the expected header fields are the ones the tag carries
  a_tag_bx :
  assert property (@(posedge clk) disable iff (!armed)
      hdr_now |-> tag_now[`TQV_TAG_BX] == exp_bx && tag_now[`TQV_TAG_EPOCH] == frame_epoch);

  a_next_event :
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n)
      hdr_now |-> ##(`TQV_FRAME) tag_now[`TQV_TAG_EV] == $past(tag_now[`TQV_TAG_EV], `TQV_FRAME) + 1'b1);

  a_next_bx :
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n)
      hdr_now |-> ##(`TQV_FRAME) (exp_orbit
                  || exp_bx == $past(exp_bx, `TQV_FRAME) + `TQV_BX_W'(`TQV_BX_STEP)));

  // ===========================================================================
  // Schedule
  // ===========================================================================
  // Each strobe follows an aligned header at its fixed offset with that
  // event's tag, and is never issued without one.  The tag carries the BX
  // latched on the event's cycle 1.
  a_copy_after_hdr :
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n)
      hdr_now |-> ##(D_COPY) (hist_copy && copy_tag == $past(tag_now, D_COPY)));

  a_copy_only :
  assert property (@(posedge clk) disable iff (!armed)
      hist_copy |-> dp_rst_n && $past(hdr_now, D_COPY) && run_reg >= 8'(D_COPY));

  a_peak_after_hdr :
  assert property (@(posedge clk) disable iff (!armed || !dp_rst_n)
      hdr_now |-> ##(D_PEAK) (peak_start && peak_tag == $past(tag_now, D_PEAK)));

  a_peak_only :
  assert property (@(posedge clk) disable iff (!armed)
      peak_start |-> dp_rst_n && $past(hdr_now, D_PEAK) && run_reg >= 8'(D_PEAK));

  // ===========================================================================
  // Epoch and banks
  // ===========================================================================
  a_snapshot_rule :
  assert property (@(posedge clk) disable iff (!armed)
      snapshot == (hdr_now && exp_orbit && commit));

  a_epoch_on_snapshot :
  assert property (@(posedge clk) disable iff (!armed)
      epoch != $past(epoch) |-> $past(snapshot) || $past(!aresetn && !presetn));

  a_commit_cleared :
  assert property (@(posedge clk) disable iff (!armed)
      $past(snapshot) && commit |-> $past(pready && pwrite));

  // one epoch per event, from its cycle 1 to its last frame cycle
  a_one_epoch_per_event :
  assert property (@(posedge clk) disable iff (!armed)
      frame_on && $past(frame_on) && !hdr_now |-> frame_epoch == $past(frame_epoch));

  a_epoch_follows_tag :
  assert property (@(posedge clk) disable iff (!armed)
      hdr_now && (aresetn || presetn) |=> epoch == $past(tag_now[`TQV_TAG_EPOCH]));

  a_bank_on_snapshot :
  assert property (@(posedge clk) disable iff (!armed)
      cfg_bank0 != $past(cfg_bank0) || cfg_bank1 != $past(cfg_bank1)
      |-> $past(snapshot) || $past(!aresetn && !presetn));

  a_bank_in_use_kept :
  assert property (@(posedge clk) disable iff (!armed)
      $past(aresetn || presetn)
      |-> ($past(epoch) ? cfg_bank1 == $past(cfg_bank1) : cfg_bank0 == $past(cfg_bank0)));

  // An event reads its bank from cycle 1 until its word on cycle L_V, so the
  // bank of its epoch must hold over that span.
  logic [7:0] left_reg[2];
  initial left_reg = '{8'd0, 8'd0};

  always @(posedge clk) begin
    for (int e = 0; e < 2; e++) begin
      if (!dp_rst_n) left_reg[e] <= 8'd0;
      else if (hdr_now && tag_now[`TQV_TAG_EPOCH] == 1'(e)) left_reg[e] <= 8'(D_USE);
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
  // Properties name the ports directly, because nets declared inside a
  // generate loop were sampled after the clock edge in Verilator 5.052.
  logic [NCOUNT*2-1:0] inc;

  assign inc = {stat_sel_count, 1'b0, stat_vtx_sent, 1'b0, stat_no_vtx,
                1'b0, stat_proto_err[2], 1'b0, stat_proto_err[1], 1'b0, stat_proto_err[0],
                1'b0, stat_align_err[2], 1'b0, stat_align_err[1], 1'b0, stat_align_err[0]};

  function automatic logic [CNT_W-1:0] step(input logic [CNT_W-1:0] value, input logic [1:0] add);
    logic [CNT_W:0] sum;
    sum = {1'b0, value} + (CNT_W + 1)'(add);
    return sum[CNT_W] ? CNT_MAX : sum[CNT_W-1:0];
  endfunction

  genvar i;
  generate
    for (i = 0; i < NCOUNT; i++) begin : g_count
      a_count_step :
      assert property (@(posedge clk) disable iff (!armed)
          presetn && !(count_clear[i] || clear_all)
          |=> counts[i*CNT_W+:CNT_W] == step($past(counts[i*CNT_W+:CNT_W]), $past(inc[2*i+:2])));

      a_count_clear :
      assert property (@(posedge clk) disable iff (!armed)
          presetn && (count_clear[i] || clear_all)
          |=> counts[i*CNT_W+:CNT_W] == CNT_W'($past(inc[2*i+:2])));

      a_count_reset :
      assert property (@(posedge clk) disable iff (!armed)
          !presetn |=> counts[i*CNT_W+:CNT_W] == '0 && !sticky[i]);

      a_sticky_set :
      assert property (@(posedge clk) disable iff (!armed)
          presetn && inc[2*i+:2] != 2'd0 |=> sticky[i]);

      a_sticky_hold :
      assert property (@(posedge clk) disable iff (!armed)
          presetn && sticky[i] && !sticky_clear[i] && !clear_all |=> sticky[i]);
    end
  endgenerate

  // ===========================================================================
  // Cover
  // ===========================================================================
  c_snapshot : cover property (@(posedge clk) disable iff (!armed) snapshot);
  c_peak : cover property (@(posedge clk) disable iff (!armed) peak_start);

  /* verilator lint_on TICKCOUNT */
  // verilog_format: on

endmodule

bind tq_pv_ctrl tq_pv_ctrl_chk u_chk (
    .clk           (clk),
    .aresetn       (aresetn),
    .presetn       (presetn),
    .dp_rst_n      (dp_rst_n),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .frame_on      (frame_on),
    .frame_cycle   (frame_cycle),
    .frame_epoch   (frame_epoch),
    .exp_bx        (exp_bx),
    .exp_orbit     (exp_orbit),
    .hdr_now       (hdr_now),
    .tag_now       (tag_now),
    .snapshot      (snapshot),
    .commit        (commit),
    .epoch         (epoch),
    .cfg_bank0     (cfg_bank0),
    .cfg_bank1     (cfg_bank1),
    .hist_copy     (hist_copy),
    .copy_tag      (copy_tag),
    .peak_start    (peak_start),
    .peak_tag      (peak_tag),
    .stat_align_err(stat_align_err),
    .stat_proto_err(stat_proto_err),
    .stat_sel_count(stat_sel_count),
    .stat_no_vtx   (stat_no_vtx),
    .stat_vtx_sent (stat_vtx_sent),
    .counts        (counts),
    .sticky        (sticky),
    .count_clear   (count_clear),
    .sticky_clear  (sticky_clear),
    .clear_all     (clear_all)
);
