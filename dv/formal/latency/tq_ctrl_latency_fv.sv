// =============================================================================
// tq_ctrl_latency_fv.sv : formal harness for the fixed schedule
// =============================================================================
`include "tq_defs.vh"

module tq_ctrl_latency_fv (
    input logic clk,
    input logic aresetn,
    input logic presetn,

    // APB, free on every cycle
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,

    // link headers and unit status, free on every cycle
    input logic [         `TQ_NPORT-1:0] hdr_valid,
    input logic [         `TQ_NPORT-1:0] hdr_orbit,
    input logic [`TQ_NPORT*`TQ_BX_W-1:0] hdr_bx,
    input logic                          ing_evt_valid,
    input logic [         `TQ_TAG_W-1:0] ing_evt_tag,
    input logic                          ing_evt_link_err,
    input logic [                   9:0] ing_evt_drop_trk,
    input logic [                   9:0] ing_evt_drop_had,
    input logic [                   9:0] ing_evt_drop_em,
    input logic [                   9:0] ing_evt_drop_mu,
    input logic [         `TQ_NPORT-1:0] ing_stat_align_err,
    input logic [         `TQ_NPORT-1:0] ing_stat_proto_err,
    input logic [                   3:0] ing_stat_oos,
    input logic                          vtx_frz_valid,
    input logic [         `TQ_TAG_W-1:0] vtx_frz_tag,
    input logic [          `TQ_Z0_W-1:0] vtx_frz_z0,
    input logic                          vtx_frz_missing,
    input logic                          vtx_stat_late,
    input logic                          vtx_stat_unmatched,
    input logic                          vtx_stat_dup,
    input logic                          out_stat_valid,
    input logic [                   5:0] out_stat_trunc,

    // starts the watch window on the cycle it is first set
    input logic watch
);

  // ===========================================================================
  // Design under proof
  // ===========================================================================
  logic [         31:0] prdata;
  logic                 pready;
  logic                 pslverr;
  logic                 dp_rst_n;
  logic [`TQ_CFG_W-1:0] cfg_bank0;
  logic [`TQ_CFG_W-1:0] cfg_bank1;
  logic                 ing_run;
  logic                 ing_hdr;
  logic [`TQ_TAG_W-1:0] ing_tag;
  logic [ `TQ_BX_W-1:0] ing_bx_exp;
  logic                 ing_orbit_exp;
  logic                 rb_rd;
  logic [          2:0] rb_rd_region;
  logic [`TQ_TAG_W-1:0] rb_rd_tag;
  logic                 link_start;
  logic [          2:0] link_region;
  logic [`TQ_TAG_W-1:0] link_tag;
  logic                 vtx_open;
  logic [`TQ_TAG_W-1:0] vtx_open_tag;
  logic [ `TQ_BX_W-1:0] vtx_open_bx;
  logic                 vtx_freeze;
  logic [`TQ_TAG_W-1:0] vtx_freeze_tag;
  logic                 vtx_start;
  logic [          2:0] vtx_region;
  logic [`TQ_TAG_W-1:0] vtx_tag;
  logic                 vtx_rel;
  logic [          2:0] vtx_rel_region;
  logic [`TQ_TAG_W-1:0] vtx_rel_tag;
  logic                 puppi_start;
  logic [          2:0] puppi_region;
  logic [`TQ_TAG_W-1:0] puppi_tag;
  logic                 out_start;
  logic [          2:0] out_region;
  logic [`TQ_TAG_W-1:0] out_tag;
  logic                 out_hdr_valid;
  logic [         63:0] out_hdr_word;

  tq_ctrl dut (
      .clk               (clk),
      .aresetn           (aresetn),
      .presetn           (presetn),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .hdr_valid         (hdr_valid),
      .hdr_orbit         (hdr_orbit),
      .hdr_bx            (hdr_bx),
      .ing_evt_valid     (ing_evt_valid),
      .ing_evt_tag       (ing_evt_tag),
      .ing_evt_link_err  (ing_evt_link_err),
      .ing_evt_drop_trk  (ing_evt_drop_trk),
      .ing_evt_drop_had  (ing_evt_drop_had),
      .ing_evt_drop_em   (ing_evt_drop_em),
      .ing_evt_drop_mu   (ing_evt_drop_mu),
      .ing_stat_align_err(ing_stat_align_err),
      .ing_stat_proto_err(ing_stat_proto_err),
      .ing_stat_oos      (ing_stat_oos),
      .vtx_frz_valid     (vtx_frz_valid),
      .vtx_frz_tag       (vtx_frz_tag),
      .vtx_frz_z0        (vtx_frz_z0),
      .vtx_frz_missing   (vtx_frz_missing),
      .vtx_stat_late     (vtx_stat_late),
      .vtx_stat_unmatched(vtx_stat_unmatched),
      .vtx_stat_dup      (vtx_stat_dup),
      .out_stat_valid    (out_stat_valid),
      .out_stat_trunc    (out_stat_trunc),
      .dp_rst_n          (dp_rst_n),
      .cfg_bank0         (cfg_bank0),
      .cfg_bank1         (cfg_bank1),
      .ing_run           (ing_run),
      .ing_hdr           (ing_hdr),
      .ing_tag           (ing_tag),
      .ing_bx_exp        (ing_bx_exp),
      .ing_orbit_exp     (ing_orbit_exp),
      .rb_rd             (rb_rd),
      .rb_rd_region      (rb_rd_region),
      .rb_rd_tag         (rb_rd_tag),
      .link_start        (link_start),
      .link_region       (link_region),
      .link_tag          (link_tag),
      .vtx_open          (vtx_open),
      .vtx_open_tag      (vtx_open_tag),
      .vtx_open_bx       (vtx_open_bx),
      .vtx_freeze        (vtx_freeze),
      .vtx_freeze_tag    (vtx_freeze_tag),
      .vtx_start         (vtx_start),
      .vtx_region        (vtx_region),
      .vtx_tag           (vtx_tag),
      .vtx_rel           (vtx_rel),
      .vtx_rel_region    (vtx_rel_region),
      .vtx_rel_tag       (vtx_rel_tag),
      .puppi_start       (puppi_start),
      .puppi_region      (puppi_region),
      .puppi_tag         (puppi_tag),
      .out_start         (out_start),
      .out_region        (out_region),
      .out_tag           (out_tag),
      .out_hdr_valid     (out_hdr_valid),
      .out_hdr_word      (out_hdr_word)
  );

  // ===========================================================================
  // Strobe table
  // ===========================================================================
  // Delays count from the ing_hdr cycle.  vtx_open, vtx_freeze and the output
  // header are single strobes and are taken as region 0.
  localparam int NSTB = 8;
  localparam int SPAN = `TQ_T_OUT_IN - `TQ_T_ING_HDR + `TQ_REGION_CYC * (`TQ_NREG - 1);
  localparam int HDR_DELAY = `TQ_T_OUT_HDR_REQ - `TQ_T_ING_HDR;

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
  // Arming
  // ===========================================================================
  // The design starts from any state, so nothing is judged before the first
  // datapath reset.
  logic armed_reg = 1'b0;
  logic armed;

  assign armed = armed_reg | ~dp_rst_n;

  always_ff @(posedge clk) armed_reg <= armed;

  // ===========================================================================
  // Watch window
  // ===========================================================================
  // One window at a time opens on a free cycle t0 and runs to t0 + SPAN.  It
  // records whether t0 had an ing_hdr and with what, so each check below
  // decides a strobe both ways: present when the event is live, absent when
  // it is not.
  logic                 busy_reg = 1'b0;
  logic [          7:0] age_reg;
  logic                 hdr_reg;
  logic                 clean_reg;
  logic [`TQ_TAG_W-1:0] tag_reg;
  logic [ `TQ_BX_W-1:0] bx_reg;
  logic                 orbit_reg;

  logic                 open;
  logic [          7:0] age;
  logic                 event_hdr;
  logic                 clean;
  logic                 live;
  logic [`TQ_TAG_W-1:0] event_tag;
  logic [ `TQ_BX_W-1:0] event_bx;
  logic                 event_orbit;

  assign open        = ~busy_reg & watch;
  assign age         = open ? 8'd0 : age_reg;
  assign event_hdr   = open ? ing_hdr : hdr_reg;
  assign clean       = (open | clean_reg) & dp_rst_n;
  assign live        = event_hdr & clean;
  assign event_tag   = open ? ing_tag : tag_reg;
  assign event_bx    = open ? ing_bx_exp : bx_reg;
  assign event_orbit = open ? ing_orbit_exp : orbit_reg;

  always_ff @(posedge clk) begin
    if (open) begin
      busy_reg <= 1'b1;
    end else if (busy_reg && int'(age_reg) == SPAN) begin
      busy_reg <= 1'b0;
    end
    age_reg   <= age + 8'd1;
    hdr_reg   <= event_hdr;
    clean_reg <= clean;
    tag_reg   <= event_tag;
    bx_reg    <= event_bx;
    orbit_reg <= event_orbit;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic window;

  assign window = (open | busy_reg) & armed;

  always_comb begin
    if (window) begin
      // every strobe of a live event at its delay, nothing in its place otherwise
      for (int s = 0; s < NSTB; s++) begin
        for (int r = 0; r < REGIONS[s]; r++) begin
          if (int'(age) == DELAY[s] + `TQ_REGION_CYC * r) begin
            assert ((stb[s] && int'(stb_region[s]) == r) == live);
            if (live) assert (stb_tag[s] == event_tag);
          end
        end
      end

      // output header with the event's own tag, BX and orbit flag
      if (int'(age) == HDR_DELAY) begin
        assert (out_hdr_valid == live);
        if (live) begin
          assert (out_hdr_word[`TQ_OHDR_EVNUM] % 256 == 32'(event_tag[`TQ_TAG_EV]));
          assert (out_hdr_word[`TQ_OHDR_EPOCH] == event_tag[`TQ_TAG_EPOCH]);
          assert (out_hdr_word[`TQ_OHDR_BX] == event_bx);
          assert (out_hdr_word[`TQ_OHDR_ORBIT] == event_orbit);
        end
      end

      // next event exactly one frame later
      if (live && age >= 8'd1 && int'(age) <= `TQ_FRAME) begin
        assert (ing_hdr == (int'(age) == `TQ_FRAME));
        if (int'(age) == `TQ_FRAME) assert (ing_tag[`TQ_TAG_EV] == event_tag[`TQ_TAG_EV] + 8'd1);
      end
    end

    // region index in range
    if (armed) begin
      for (int s = 0; s < NSTB; s++) begin
        if (stb[s]) assert (int'(stb_region[s]) < REGIONS[s]);
      end
      assert (vtx_open == ing_hdr);
      if (vtx_open) assert (vtx_open_bx == ing_bx_exp);
    end
  end

  // ===========================================================================
  // Induction lemmas
  // ===========================================================================
  // These tie the window to the frame counter, the event history and the
  // header ring, so that k-induction closes at a short depth.  They are
  // proved along with the properties above.
  localparam int HIST = 4;

  logic            aligned_now;
  logic [     5:0] phase_now;
  logic            start_now;
  logic [HIST-1:0] hist_valid_now;
  logic [HIST-1:0][`TQ_TAG_W-1:0] hist_now;
  logic [     7:0] event_low_now;
  logic [     3:0][ `TQ_BX_W-1:0] ring_bx;
  logic [     3:0]                ring_orbit;
  logic [     3:0][          7:0] ring_event;

  assign aligned_now    = dut.u_frame.aligned_reg;
  assign phase_now      = dut.u_frame.phase_reg;
  assign start_now      = dut.u_frame.start_reg;
  assign hist_valid_now = dut.u_frame.hist_valid_reg;
  assign hist_now       = dut.u_frame.hist_reg;
  assign event_low_now  = dut.u_frame.event_reg[7:0];
  assign ring_bx        = {dut.u_hdr.g_entry[3].bx_reg, dut.u_hdr.g_entry[2].bx_reg,
                           dut.u_hdr.g_entry[1].bx_reg, dut.u_hdr.g_entry[0].bx_reg};
  assign ring_orbit     = {dut.u_hdr.g_entry[3].orbit_reg, dut.u_hdr.g_entry[2].orbit_reg,
                           dut.u_hdr.g_entry[1].orbit_reg, dut.u_hdr.g_entry[0].orbit_reg};
  assign ring_event     = {dut.u_hdr.g_entry[3].event_reg[7:0], dut.u_hdr.g_entry[2].event_reg[7:0],
                           dut.u_hdr.g_entry[1].event_reg[7:0], dut.u_hdr.g_entry[0].event_reg[7:0]};

  // window state as the registers see it, resets up to the previous cycle
  logic       held;
  logic [1:0] slot;
  logic [1:0] entry;

  assign held  = busy_reg & hdr_reg & clean_reg;
  assign slot  = 2'((int'(age_reg) - 1) / `TQ_FRAME);
  assign entry = tag_reg[1:0];

  always_comb begin
    assert (!busy_reg || (age_reg >= 8'd1 && int'(age_reg) <= SPAN));

    if (armed_reg) begin
      // frame counter
      if (aligned_now) begin
        assert (int'(phase_now) < `TQ_FRAME);
        assert (start_now == (phase_now == 6'd0));
      end else begin
        assert (!start_now);
        assert (hist_valid_now == '0);
      end

      // the watched event sits in the history at its own age
      if (held) begin
        assert (aligned_now);
        assert (int'(phase_now) == int'(age_reg) % `TQ_FRAME);
        assert (hist_valid_now[slot]);
        assert (hist_now[slot] == tag_reg);
        assert (int'(event_low_now) == (int'(tag_reg[`TQ_TAG_EV]) + int'(age_reg) / `TQ_FRAME) % 256);
        if (int'(age_reg) <= HDR_DELAY) begin
          assert (ring_bx[entry] == bx_reg);
          assert (ring_orbit[entry] == orbit_reg);
          assert (ring_event[entry] == tag_reg[`TQ_TAG_EV]);
        end
      end

      // and no other event holds that age
      if (busy_reg && !held && aligned_now && int'(phase_now) == int'(age_reg) % `TQ_FRAME)
        assert (!hist_valid_now[slot]);
    end
  end

  // A window reaching the output header is past the depth that cover mode
  // finishes in, so only its start is covered here.
  always_comb begin
    cover (window && live && age == 8'd2);
    cover (window && event_hdr && !clean && age == 8'd2);
  end

endmodule
