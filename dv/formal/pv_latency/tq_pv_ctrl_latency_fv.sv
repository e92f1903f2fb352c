// =============================================================================
// tq_pv_ctrl_latency_fv.sv : formal harness for the tq_pvfind schedule
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pv_ctrl_latency_fv (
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

    // registered link headers and unit status, free on every cycle
    input logic [          `TQV_NLINK-1:0] hdr_valid,
    input logic [          `TQV_NLINK-1:0] hdr_orbit,
    input logic [`TQV_NLINK*`TQV_BX_W-1:0] hdr_bx,
    input logic [          `TQV_NLINK-1:0] stat_align_err,
    input logic [          `TQV_NLINK-1:0] stat_proto_err,
    input logic [      `TQV_SEL_CNT_W-1:0] stat_sel_count,
    input logic                            stat_no_vtx,
    input logic                            stat_vtx_sent,

    // starts the watch window on the cycle it is first set
    input logic watch
);

  // ===========================================================================
  // Design under proof
  // ===========================================================================
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  dp_rst_n;
  logic                  frame_on;
  logic [           5:0] frame_cycle;
  logic                  frame_epoch;
  logic [ `TQV_BX_W-1:0] exp_bx;
  logic                  exp_orbit;
  logic                  hist_copy;
  logic                  peak_start;
  logic [`TQV_TAG_W-1:0] peak_tag;
  logic [`TQV_CFG_W-1:0] cfg_bank0;
  logic [`TQV_CFG_W-1:0] cfg_bank1;

  tq_pv_ctrl dut (
      .clk           (clk),
      .aresetn       (aresetn),
      .presetn       (presetn),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .hdr_valid     (hdr_valid),
      .hdr_orbit     (hdr_orbit),
      .hdr_bx        (hdr_bx),
      .stat_align_err(stat_align_err),
      .stat_proto_err(stat_proto_err),
      .stat_sel_count(stat_sel_count),
      .stat_no_vtx   (stat_no_vtx),
      .stat_vtx_sent (stat_vtx_sent),
      .dp_rst_n      (dp_rst_n),
      .frame_on      (frame_on),
      .frame_cycle   (frame_cycle),
      .frame_epoch   (frame_epoch),
      .exp_bx        (exp_bx),
      .exp_orbit     (exp_orbit),
      .hist_copy     (hist_copy),
      .peak_start    (peak_start),
      .peak_tag      (peak_tag),
      .cfg_bank0     (cfg_bank0),
      .cfg_bank1     (cfg_bank1)
  );

  // ===========================================================================
  // Strobe table
  // ===========================================================================
  // Delays count from cycle 1 of the event, the cycle of its header in the
  // ingress input register.
  localparam int NSTB = 2;
  localparam int FRAME = `TQV_FRAME;
  localparam int D_COPY = `TQV_T_COPY - `TQV_T_ING_HDR;
  localparam int D_PEAK = `TQV_T_PEAK - `TQV_T_ING_HDR;
  localparam int SPAN = D_PEAK;
  localparam int DELAY[NSTB] = '{D_COPY, D_PEAK};

  logic                                  hdr;
  logic [`TQV_TAG_W-1:0]                 tag;
  logic [      NSTB-1:0]                 stb;
  logic [      NSTB-1:0][`TQV_TAG_W-1:0] stb_tag;

  assign hdr     = dut.hdr_now;
  assign tag     = dut.tag_now;
  assign stb     = {peak_start, hist_copy};
  assign stb_tag = {peak_tag, dut.copy_tag};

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
  // records whether t0 was cycle 1 of an event and with which tag, so each
  // check below decides a strobe both ways: present when the event is live,
  // absent when it is not.
  logic                  busy_reg = 1'b0;
  logic [           7:0] age_reg;
  logic                  hdr_reg;
  logic                  clean_reg;
  logic [`TQV_TAG_W-1:0] tag_reg;

  logic                  open;
  logic [           7:0] age;
  logic                  event_hdr;
  logic                  clean;
  logic                  live;
  logic [`TQV_TAG_W-1:0] event_tag;

  assign open      = ~busy_reg & watch;
  assign age       = open ? 8'd0 : age_reg;
  assign event_hdr = open ? hdr : hdr_reg;
  assign clean     = (open | clean_reg) & dp_rst_n;
  assign live      = event_hdr & clean;
  assign event_tag = open ? tag : tag_reg;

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
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic window;

  assign window = (open | busy_reg) & armed;

  always_comb begin
    if (window) begin
      // both strobes of a live event at their delays with its tag, and
      // nothing in their place otherwise
      for (int s = 0; s < NSTB; s++) begin
        if (int'(age) == DELAY[s]) begin
          assert (stb[s] == live);
          if (live) assert (stb_tag[s] == event_tag);
        end
      end

      // next event exactly one frame later
      if (live && age >= 8'd1 && int'(age) <= FRAME) begin
        assert (hdr == (int'(age) == FRAME));
        if (int'(age) == FRAME) assert (tag[`TQV_TAG_EV] == event_tag[`TQV_TAG_EV] + 8'd1);
      end
    end

    // the frame seen by tq_pv_ingress, and the BX each tag carries
    if (armed) begin
      assert (hdr == (frame_on && frame_cycle == 6'd0));
      if (frame_on) assert (int'(frame_cycle) < FRAME);
      if (hdr) begin
        assert (tag[`TQV_TAG_BX] == exp_bx);
        assert (tag[`TQV_TAG_EPOCH] == frame_epoch);
      end
    end
  end

  // ===========================================================================
  // Induction lemmas
  // ===========================================================================
  // These tie the window to the frame cycle, the event history and the
  // strobe registers, so that k-induction closes at a short depth.  They are
  // proved along with the properties above.
  localparam int HIST = 2;
  localparam int SLOT[NSTB] = '{D_COPY / FRAME, D_PEAK / FRAME};
  localparam int PHASE[NSTB] = '{D_COPY % FRAME, D_PEAK % FRAME};

  logic                            aligned_now;
  logic [     5:0]                 phase_now;
  logic                            start_now;
  logic [HIST-1:0]                 hist_valid_now;
  logic [HIST-1:0][`TQV_TAG_W-1:0] hist_now;
  logic [     7:0]                 event_low_now;
  logic [NSTB-1:0]                 stb_reg;
  logic [NSTB-1:0][`TQV_TAG_W-1:0] stb_tag_reg;

  assign aligned_now    = dut.u_frame.aligned_reg;
  assign phase_now      = dut.u_frame.phase_reg;
  assign start_now      = dut.u_frame.start_reg;
  assign hist_valid_now = dut.u_frame.hist_valid_reg;
  assign hist_now       = dut.u_frame.hist_reg;
  assign event_low_now  = dut.u_frame.event_reg[7:0];
  assign stb_reg        = {dut.u_peak.strobe_reg, dut.u_copy.strobe_reg};
  assign stb_tag_reg    = {dut.u_peak.tag_reg, dut.u_copy.tag_reg};

  // window state as the registers see it, resets up to the previous cycle
  logic       held;
  logic [7:0] ago;
  logic       slot;

  assign held = busy_reg & hdr_reg & clean_reg;
  assign ago  = 8'((int'(age_reg) - 1) / FRAME);
  assign slot = ago[0];

  always_comb begin
    assert (!busy_reg || (age_reg >= 8'd1 && int'(age_reg) <= SPAN));

    if (armed_reg) begin
      // frame cycle and history shape
      if (aligned_now) begin
        assert (int'(phase_now) < FRAME);
        assert (start_now == (phase_now == 6'd0));
        assert (hist_valid_now[0]);
      end else begin
        assert (phase_now == 6'd0);
        assert (!start_now);
        assert (hist_valid_now == '0);
      end
      for (int k = 1; k < HIST; k++) begin
        if (hist_valid_now[k]) assert (hist_valid_now[k-1]);
      end

      // each strobe register holds the decode of the state it was loaded for
      for (int s = 0; s < NSTB; s++) begin
        assert (stb_reg[s] == (hist_valid_now[SLOT[s]] && int'(phase_now) == PHASE[s]));
        if (stb_reg[s]) assert (stb_tag_reg[s] == hist_now[SLOT[s]]);
      end

      // the watched event sits in the history at its own age
      if (held) begin
        assert (aligned_now);
        assert (int'(phase_now) == int'(age_reg) % FRAME);
        assert (hist_valid_now[slot]);
        assert (hist_now[slot] == tag_reg);
      end

      // and no other event holds that age
      if (busy_reg && !held && aligned_now && int'(phase_now) == int'(age_reg) % FRAME)
        assert (!hist_valid_now[slot]);

      // tags in the history follow the event number
      for (int k = 0; k < HIST; k++) begin
        if (hist_valid_now[k]) assert (hist_now[k][`TQV_TAG_EV] == event_low_now - 8'(k));
      end
    end
  end

  // A window reaching the peak start is past the depth that cover mode
  // finishes in, so only its start is covered here.
  always_comb begin
    cover (window && live && age == 8'd2);
    cover (window && event_hdr && !clean && age == 8'd2);
  end

endmodule
