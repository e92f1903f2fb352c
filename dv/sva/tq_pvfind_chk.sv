// =============================================================================
// tq_pvfind_chk.sv : tq_pvfind vertex stream and schedule checker
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pvfind_chk (
    input logic clk,
    input logic aresetn,
    input logic presetn,

    input logic        m_vtx_tvalid,
    input logic [63:0] m_vtx_tdata,
    input logic        m_vtx_tlast,

    // hand-off nets of the top level
    input logic                  dp_rst_n,
    input logic                  frame_on,
    input logic [           5:0] frame_cycle,
    input logic                  frame_epoch,
    input logic [ `TQV_BX_W-1:0] exp_bx,
    input logic                  peak_start,
    // the event number of the tag is checked in tq_pv_ctrl_chk
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [`TQV_TAG_W-1:0] peak_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  stat_no_vtx,
    input logic                  stat_vtx_sent
);

  // verilog_format: off
  // The word leaves on cycle L_V of its event and the header is seen on
  // cycle 1, so D_WORD cycles lie between them.
  localparam int D_WORD = `TQV_LATENCY - `TQV_T_ING_HDR;
  localparam int D_PEAK = `TQV_T_PEAK - `TQV_T_ING_HDR;
  localparam int FRAME = `TQV_FRAME;

  // the checks look back up to one latency
  /* verilator lint_off TICKCOUNT */

  // ===========================================================================
  // Arming and run length
  // ===========================================================================
  // The design starts from random state, so nothing is checked before both
  // resets have been seen together.
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!aresetn && !presetn) armed <= 1'b1;

  // cycles in a row with the datapath out of reset, up to the previous one
  logic [7:0] run_reg;
  initial run_reg = 8'd0;
  always @(posedge clk) run_reg <= !dp_rst_n ? 8'd0 : (run_reg == 8'hff) ? run_reg : run_reg + 8'd1;

  // cycle 1 of an aligned event, when its BX and epoch are latched
  logic hdr;
  assign hdr = frame_on && frame_cycle == 6'd0;

  // ===========================================================================
  // Words
  // ===========================================================================
  // At most one word per event, exactly L_V after its header.  A word may
  // still leave on the first reset cycle, because it was loaded before.
  a_word_on_time :
  assert property (@(posedge clk) disable iff (!armed)
      m_vtx_tvalid |-> $past(hdr, D_WORD) && run_reg >= 8'(D_WORD));

  a_word_spacing :
  assert property (@(posedge clk) disable iff (!armed)
      m_vtx_tvalid |=> !m_vtx_tvalid [* FRAME - 1]);

  // the word carries the BX latched on its own event's cycle 1
  a_word_bx :
  assert property (@(posedge clk) disable iff (!armed)
      m_vtx_tvalid |-> m_vtx_tdata[`TQV_VTX_BX] == $past(exp_bx, D_WORD));

  a_start_tag :
  assert property (@(posedge clk) disable iff (!armed)
      peak_start |-> $past(hdr, D_PEAK)
                     && peak_tag[`TQV_TAG_BX] == $past(exp_bx, D_PEAK)
                     && peak_tag[`TQV_TAG_EPOCH] == $past(frame_epoch, D_PEAK));

  a_word_layout :
  assert property (@(posedge clk) disable iff (!armed)
      m_vtx_tvalid |-> m_vtx_tlast && m_vtx_tdata[63:`TQV_VTX_USED_W] == '0);

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!armed)
      !m_vtx_tvalid |-> m_vtx_tdata == 64'd0 && !m_vtx_tlast);

  // tvalid is low from the cycle after the first reset cycle
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!armed) $past(!aresetn) |-> !m_vtx_tvalid);

  a_resync_quiet :
  assert property (@(posedge clk) disable iff (!armed) $past(!dp_rst_n) |-> !m_vtx_tvalid);

  // ===========================================================================
  // Epoch
  // ===========================================================================
  // one epoch per event, held over its whole frame
  a_one_epoch :
  assert property (@(posedge clk) disable iff (!armed)
      frame_on && $past(frame_on) && !hdr |-> frame_epoch == $past(frame_epoch));

  // ===========================================================================
  // Word outcome
  // ===========================================================================
  // Every event that runs to its cycle L_V + 1 is counted once, as sent or as
  // having no vertex, and a sent word is counted only after a word.
  a_outcome_counted :
  assert property (@(posedge clk) disable iff (!armed)
      dp_rst_n && $past(hdr, D_WORD + 1) && run_reg >= 8'(D_WORD + 1)
      |-> stat_no_vtx != stat_vtx_sent);

  a_outcome_only :
  assert property (@(posedge clk) disable iff (!armed)
      stat_no_vtx || stat_vtx_sent |-> $past(hdr, D_WORD + 1) && run_reg >= 8'(D_WORD + 1));

  a_sent_after_word :
  assert property (@(posedge clk) disable iff (!armed)
      stat_vtx_sent |-> $past(m_vtx_tvalid) && !stat_no_vtx);

  a_word_counted :
  assert property (@(posedge clk) disable iff (!armed)
      m_vtx_tvalid && dp_rst_n |=> stat_vtx_sent || !dp_rst_n);

  /* verilator lint_on TICKCOUNT */
  // verilog_format: on

endmodule

bind tq_pvfind tq_pvfind_chk u_pvfind_chk (
    .clk          (clk),
    .aresetn      (aresetn),
    .presetn      (presetn),
    .m_vtx_tvalid (m_vtx_tvalid),
    .m_vtx_tdata  (m_vtx_tdata),
    .m_vtx_tlast  (m_vtx_tlast),
    .dp_rst_n     (dp_rst_n),
    .frame_on     (frame_on),
    .frame_cycle  (frame_cycle),
    .frame_epoch  (frame_epoch),
    .exp_bx       (exp_bx),
    .peak_start   (peak_start),
    .peak_tag     (peak_tag),
    .stat_no_vtx  (stat_no_vtx),
    .stat_vtx_sent(stat_vtx_sent)
);
