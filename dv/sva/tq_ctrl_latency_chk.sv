// =============================================================================
// tq_ctrl_latency_chk.sv : fixed schedule and output header assertions
// =============================================================================
`include "tq_defs.vh"

module tq_ctrl_latency_chk (
    input logic                 clk,
    input logic                 dp_rst_n,
    input logic                 ing_hdr,
    input logic [`TQ_TAG_W-1:0] ing_tag,
    input logic [ `TQ_BX_W-1:0] ing_bx_exp,
    input logic                 ing_orbit_exp,
    input logic                 rb_rd,
    input logic [          2:0] rb_rd_region,
    input logic [`TQ_TAG_W-1:0] rb_rd_tag,
    input logic                 link_start,
    input logic [          2:0] link_region,
    input logic [`TQ_TAG_W-1:0] link_tag,
    input logic                 vtx_open,
    input logic [`TQ_TAG_W-1:0] vtx_open_tag,
    input logic [ `TQ_BX_W-1:0] vtx_open_bx,
    input logic                 vtx_freeze,
    input logic [`TQ_TAG_W-1:0] vtx_freeze_tag,
    input logic                 vtx_start,
    input logic [          2:0] vtx_region,
    input logic [`TQ_TAG_W-1:0] vtx_tag,
    input logic                 vtx_rel,
    input logic [          2:0] vtx_rel_region,
    input logic [`TQ_TAG_W-1:0] vtx_rel_tag,
    input logic                 puppi_start,
    input logic [          2:0] puppi_region,
    input logic [`TQ_TAG_W-1:0] puppi_tag,
    input logic                 out_start,
    input logic [          2:0] out_region,
    input logic [`TQ_TAG_W-1:0] out_tag,
    input logic                 out_hdr_valid,
    // the status fields are checked by the top-level scoreboard
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [         63:0] out_hdr_word
    /* verilator lint_on UNUSEDSIGNAL */
);

  // verilog_format: off
  localparam int NSTB = 8;
  localparam int SPAN = `TQ_T_OUT_IN - `TQ_T_ING_HDR + `TQ_REGION_CYC * (`TQ_NREG - 1);
  localparam int HDR_DELAY = `TQ_T_OUT_HDR_REQ - `TQ_T_ING_HDR;
  localparam int UP_MAX = SPAN + 1;

  // single strobes are taken as region 0
  localparam int DELAY[NSTB] = '{
      0,
      `TQ_T_RB_RD - `TQ_T_ING_HDR,
      `TQ_T_LINK_IN - `TQ_T_ING_HDR,
      `TQ_T_VTX_FREEZE - `TQ_T_ING_HDR,
      `TQ_T_VTX_IN - `TQ_T_ING_HDR,
      `TQ_T_VTX_REL - `TQ_T_ING_HDR,
      `TQ_T_PUPPI_IN - `TQ_T_ING_HDR,
      `TQ_T_OUT_IN - `TQ_T_ING_HDR
  };
  localparam int REGIONS[NSTB] = '{1, `TQ_NREG, `TQ_NREG, 1, `TQ_NREG, `TQ_NREG, `TQ_NREG, `TQ_NREG};

  // the schedule checks look back up to SPAN cycles
  /* verilator lint_off TICKCOUNT */

  // only the low event bits travel in the tag
  /* verilator lint_off UNUSEDSIGNAL */
  logic [`TQ_EVNUM_W-1:0] hdr_event;
  /* verilator lint_on UNUSEDSIGNAL */

  assign hdr_event = out_hdr_word[`TQ_OHDR_EVNUM];

  logic [NSTB-1:0]                stb;
  logic [NSTB-1:0][          2:0] stb_region;
  logic [NSTB-1:0][`TQ_TAG_W-1:0] stb_tag;

  assign stb        = {out_start, puppi_start, vtx_rel, vtx_start, vtx_freeze, link_start, rb_rd,
                       vtx_open};
  assign stb_region = {out_region, puppi_region, vtx_rel_region, vtx_region, 3'd0, link_region,
                       rb_rd_region, 3'd0};
  assign stb_tag    = {out_tag, puppi_tag, vtx_rel_tag, vtx_tag, vtx_freeze_tag, link_tag,
                       rb_rd_tag, vtx_open_tag};

  // ===========================================================================
  // Run length
  // ===========================================================================
  // up_reg counts the cycles before this one with the datapath out of reset,
  // so an event D cycles back is still in flight when up_reg is at least D
  // and dp_rst_n is high.  Simulation starts from random state, so nothing
  // is checked before the first datapath reset.
  logic                     armed;
  logic [$clog2(UP_MAX+1)-1:0] up_reg;

  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      armed  <= 1'b1;
      up_reg <= '0;
    end else if (int'(up_reg) < UP_MAX) begin
      up_reg <= up_reg + 1'b1;
    end
  end

  // ===========================================================================
  // Strobes
  // ===========================================================================
  // Each strobe of region r comes exactly DELAY + 8r cycles after its ing_hdr,
  // with the event's tag, and never without that ing_hdr.
  for (genvar s = 0; s < NSTB; s++) begin : g_stb
    for (genvar r = 0; r < REGIONS[s]; r++) begin : g_region
      localparam int D = DELAY[s] + `TQ_REGION_CYC * r;

      if (D == 0) begin : g_now
        a_on_time :
        assert property (@(posedge clk) disable iff (!armed)
            ing_hdr |-> stb[s] && stb_tag[s] == ing_tag);

        a_source :
        assert property (@(posedge clk) disable iff (!armed) stb[s] |-> ing_hdr);
      end else begin : g_later
        a_on_time :
        assert property (@(posedge clk) disable iff (!armed)
            dp_rst_n && int'(up_reg) >= D && $past(ing_hdr, D)
            |-> stb[s] && int'(stb_region[s]) == r && stb_tag[s] == $past(ing_tag, D));

        a_source :
        assert property (@(posedge clk) disable iff (!armed)
            stb[s] && int'(stb_region[s]) == r
            |-> dp_rst_n && int'(up_reg) >= D && $past(ing_hdr, D));
      end
    end

    a_region_range :
    assert property (@(posedge clk) disable iff (!armed)
        stb[s] |-> int'(stb_region[s]) < REGIONS[s]);
  end

  a_open_bx :
  assert property (@(posedge clk) disable iff (!armed) vtx_open |-> vtx_open_bx == ing_bx_exp);

  // ===========================================================================
  // Output header
  // ===========================================================================
  a_out_hdr_on_time :
  assert property (@(posedge clk) disable iff (!armed)
      dp_rst_n && int'(up_reg) >= HDR_DELAY && $past(ing_hdr, HDR_DELAY) |-> out_hdr_valid);

  a_out_hdr_source :
  assert property (@(posedge clk) disable iff (!armed)
      out_hdr_valid |-> dp_rst_n && int'(up_reg) >= HDR_DELAY && $past(ing_hdr, HDR_DELAY));

  a_out_hdr_word :
  assert property (@(posedge clk) disable iff (!armed)
      out_hdr_valid
      |-> hdr_event[7:0] == $past(ing_tag[`TQ_TAG_EV], HDR_DELAY)
       && out_hdr_word[`TQ_OHDR_EPOCH] == $past(ing_tag[`TQ_TAG_EPOCH], HDR_DELAY)
       && out_hdr_word[`TQ_OHDR_BX] == $past(ing_bx_exp, HDR_DELAY)
       && out_hdr_word[`TQ_OHDR_ORBIT] == $past(ing_orbit_exp, HDR_DELAY));

  // ===========================================================================
  // Event period
  // ===========================================================================
  a_hdr_next :
  assert property (@(posedge clk) disable iff (!armed)
      dp_rst_n && int'(up_reg) >= `TQ_FRAME && $past(ing_hdr, `TQ_FRAME)
      |-> ing_hdr && ing_tag[`TQ_TAG_EV] == $past(ing_tag[`TQ_TAG_EV], `TQ_FRAME) + 1'b1);

  for (genvar k = 1; k < `TQ_FRAME; k++) begin : g_gap
    a_hdr_not_early :
    assert property (@(posedge clk) disable iff (!armed)
        ing_hdr && int'(up_reg) >= k |-> !$past(ing_hdr, k));
  end

  /* verilator lint_on TICKCOUNT */
  // verilog_format: on

endmodule

// =============================================================================
// Output header beat
// =============================================================================
// Kept beside the schedule checks that it completes, so it is waived from the
// one-module-per-file rule.
/* verilator lint_off DECLFILENAME */
module tq_outsort_hdr_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        out_hdr_valid,
    input logic [63:0] out_hdr_word,
    input logic        m_pf0_tvalid,
    input logic [63:0] m_pf0_tdata,
    input logic        m_pf0_tuser,
    input logic        m_pf1_tuser,
    input logic        m_pf2_tuser
);

  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  // the header beat leaves on the cycle after out_hdr_valid, on every stream
  a_tuser_after_hdr :
  assert property (@(posedge clk) disable iff (!armed)
      m_pf0_tuser == $past(rst_n && out_hdr_valid)
      && m_pf1_tuser == m_pf0_tuser && m_pf2_tuser == m_pf0_tuser);

  a_hdr_beat :
  assert property (@(posedge clk) disable iff (!armed)
      m_pf0_tuser |-> m_pf0_tvalid && m_pf0_tdata == $past(out_hdr_word));

endmodule
/* verilator lint_on DECLFILENAME */

bind tq_ctrl tq_ctrl_latency_chk u_latency_chk (
    .clk           (clk),
    .dp_rst_n      (dp_rst_n),
    .ing_hdr       (ing_hdr),
    .ing_tag       (ing_tag),
    .ing_bx_exp    (ing_bx_exp),
    .ing_orbit_exp (ing_orbit_exp),
    .rb_rd         (rb_rd),
    .rb_rd_region  (rb_rd_region),
    .rb_rd_tag     (rb_rd_tag),
    .link_start    (link_start),
    .link_region   (link_region),
    .link_tag      (link_tag),
    .vtx_open      (vtx_open),
    .vtx_open_tag  (vtx_open_tag),
    .vtx_open_bx   (vtx_open_bx),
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
    .out_hdr_valid (out_hdr_valid),
    .out_hdr_word  (out_hdr_word)
);

bind tq_outsort tq_outsort_hdr_chk u_hdr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .out_hdr_valid(out_hdr_valid),
    .out_hdr_word (out_hdr_word),
    .m_pf0_tvalid (m_pf0_tvalid),
    .m_pf0_tdata  (m_pf0_tdata),
    .m_pf0_tuser  (m_pf0_tuser),
    .m_pf1_tuser  (m_pf1_tuser),
    .m_pf2_tuser  (m_pf2_tuser)
);
