// =============================================================================
// tq_jm_ctrl_latency_fv.sv : formal harness for the tq_jetmet schedule
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_ctrl_latency_fv (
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

    // stage-1 headers and unit status, free on every cycle
    input logic [   `TQJ_NSTREAM-1:0] ing_hdr_seen,
    input logic [`TQJ_NSTREAM*64-1:0] ing_hdr_word,
    input logic [   `TQJ_NSTREAM-1:0] ing_proto_err,
    input logic                       os_stat_jet_trunc,
    input logic                       os_stat_jet_sat,
    input logic                       os_stat_met_sat,

    // starts the watch window on the cycle it is first set
    input logic watch
);

  // ===========================================================================
  // Design under proof
  // ===========================================================================
  logic [            31:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    dp_rst_n;
  logic                    ing_active;
  logic [             5:0] ing_beat;
  logic                    epoch;
  logic [  `TQJ_CFG_W-1:0] cfg_bank0;
  logic [  `TQJ_CFG_W-1:0] cfg_bank1;
  logic                    met_start;
  logic                    cone_load;
  logic                    cone_load_sel;
  logic [  `TQJ_TAG_W-1:0] cone_load_tag;
  logic                    os_rank;
  logic                    os_rank_sel;
  logic [`TQJ_HINFO_W-1:0] os_hinfo;

  tq_jm_ctrl dut (
      .clk              (clk),
      .aresetn          (aresetn),
      .presetn          (presetn),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .dp_rst_n         (dp_rst_n),
      .ing_hdr_seen     (ing_hdr_seen),
      .ing_hdr_word     (ing_hdr_word),
      .ing_proto_err    (ing_proto_err),
      .ing_active       (ing_active),
      .ing_beat         (ing_beat),
      .epoch            (epoch),
      .cfg_bank0        (cfg_bank0),
      .cfg_bank1        (cfg_bank1),
      .met_start        (met_start),
      .cone_load        (cone_load),
      .cone_load_sel    (cone_load_sel),
      .cone_load_tag    (cone_load_tag),
      .os_rank          (os_rank),
      .os_rank_sel      (os_rank_sel),
      .os_hinfo         (os_hinfo),
      .os_stat_jet_trunc(os_stat_jet_trunc),
      .os_stat_jet_sat  (os_stat_jet_sat),
      .os_stat_met_sat  (os_stat_met_sat)
  );

  // ===========================================================================
  // Strobe table
  // ===========================================================================
  // Delays count from the header cycle (cycle 1 of the event).  stat_take is
  // the cycle on which the output stage flags are counted.
  localparam int NSTB = 4;
  localparam int FRAME = `TQJ_FRAME;
  localparam int D_MET = `TQJ_T_MET_START - `TQJ_T_ING_HDR;
  localparam int D_LOAD = `TQJ_T_LOAD - `TQJ_T_ING_HDR;
  localparam int D_RANK = `TQJ_T_RANK - `TQJ_T_ING_HDR;
  localparam int D_TAKE = `TQJ_LATENCY - `TQJ_T_ING_HDR;
  localparam int SPAN = D_TAKE;
  localparam int DELAY[NSTB] = '{D_MET, D_LOAD, D_RANK, D_TAKE};

  logic            hdr;
  logic [NSTB-1:0] stb;

  assign hdr = dut.hdr;
  assign stb = {dut.stat_take, os_rank, cone_load, met_start};

  // ===========================================================================
  // Arming
  // ===========================================================================
  // The design starts from any state, so nothing is judged until the first
  // datapath reset has taken effect.  Strobes are plain registers, so on the
  // reset cycle itself they still show that state.
  logic armed_reg = 1'b0;
  logic armed;

  assign armed = armed_reg;

  always_ff @(posedge clk) armed_reg <= armed_reg | ~dp_rst_n;

  // ===========================================================================
  // Watch window
  // ===========================================================================
  // One window at a time opens on a free cycle t0 and runs to t0 + SPAN.  It
  // records whether t0 was a header cycle and of which event, so each check
  // below decides a strobe both ways.  A strobe is a register, so one due on
  // a datapath reset cycle is still seen, and clean covers the cycles from t0
  // up to the one before.
  logic                    busy_reg = 1'b0;
  logic [             7:0] age_reg;
  logic                    hdr_reg;
  logic                    clean_reg;
  logic [  `TQJ_TAG_W-1:0] tag_reg;
  logic [   `TQJ_BX_W-1:0] bx_reg;
  logic                    orbit_reg;
  logic [`TQJ_EVNUM_W-1:0] event_reg;

  logic                    open;
  logic [             7:0] age;
  logic                    event_hdr;
  logic                    live;
  logic [  `TQJ_TAG_W-1:0] event_tag;
  logic [   `TQJ_BX_W-1:0] event_bx;
  logic                    event_orbit;
  logic [`TQJ_EVNUM_W-1:0] event_number;

  assign open         = ~busy_reg & watch;
  assign age          = open ? 8'd0 : age_reg;
  assign event_hdr    = open ? hdr : hdr_reg;
  assign live         = event_hdr & (open | clean_reg);
  assign event_tag    = open ? dut.tag_now : tag_reg;
  assign event_bx     = open ? dut.bx_now : bx_reg;
  assign event_orbit  = open ? dut.orbit_now : orbit_reg;
  assign event_number = open ? dut.event_now : event_reg;

  always_ff @(posedge clk) begin
    if (open) begin
      busy_reg <= 1'b1;
    end else if (busy_reg && int'(age_reg) == SPAN) begin
      busy_reg <= 1'b0;
    end
    age_reg   <= age + 8'd1;
    hdr_reg   <= event_hdr;
    clean_reg <= (open | clean_reg) & dp_rst_n;
    tag_reg   <= event_tag;
    bx_reg    <= event_bx;
    orbit_reg <= event_orbit;
    event_reg <= event_number;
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
        if (int'(age) == DELAY[s]) assert (stb[s] == live);
      end

      // engine select and tag of the load
      if (int'(age) == D_LOAD && live) begin
        assert (cone_load_tag == event_tag);
        assert (cone_load_sel == event_tag[0]);
      end

      // header fields of the event for the output stage
      if (int'(age) == D_RANK && live) begin
        assert (os_rank_sel == event_tag[0]);
        assert (os_hinfo[`TQJ_HINFO_EVNUM] == event_number);
        assert (os_hinfo[`TQJ_HINFO_EPOCH] == event_tag[`TQJ_TAG_EPOCH]);
        assert (os_hinfo[`TQJ_HINFO_BX] == event_bx);
        assert (os_hinfo[`TQJ_HINFO_ORBIT] == event_orbit);
      end

      // next event exactly one frame later, while the datapath runs
      if (live && age >= 8'd1 && int'(age) <= `TQJ_FRAME && dp_rst_n) begin
        assert (hdr == (int'(age) == `TQJ_FRAME));
        if (int'(age) == `TQJ_FRAME) assert (dut.event_now == event_number + 32'd1);
      end
    end

    // the beat seen by tq_jm_ingress
    if (armed) begin
      if (hdr) assert (ing_active && ing_beat == 6'd0);
      if (ing_active) assert (int'(ing_beat) < `TQJ_FRAME);
    end
  end

  // ===========================================================================
  // Induction lemmas
  // ===========================================================================
  // These tie the window to the frame beat, the event history, the strobe
  // registers and the event ring, so that k-induction closes at a short
  // depth.  They are proved along with the properties above.
  localparam int HIST = 4;
  localparam int SLOT[NSTB] = '{0, 0, 2, 3};
  localparam int PHASE[NSTB] = '{D_MET % FRAME, D_LOAD % FRAME, D_RANK % FRAME, D_TAKE % FRAME};

  logic                                      aligned_now;
  logic [             5:0]                   beat_now;
  logic [        HIST-1:0]                   hist_valid_now;
  logic [        HIST-1:0][  `TQJ_TAG_W-1:0] hist_now;
  logic [`TQJ_EVNUM_W-1:0]                   event_now;
  logic [        NSTB-1:0]                   stb_reg;
  logic [        NSTB-1:0][  `TQJ_TAG_W-1:0] stb_tag;
  logic [             3:0][   `TQJ_BX_W-1:0] ring_bx;
  logic [             3:0]                   ring_orbit;
  logic [             3:0]                   ring_epoch;
  logic [             3:0][`TQJ_EVNUM_W-1:0] ring_event;

  assign aligned_now = dut.u_frame.aligned_reg;
  assign beat_now = dut.u_frame.beat_reg;
  assign hist_valid_now = dut.u_sched.hist_valid_reg;
  assign hist_now = dut.u_sched.hist_reg;
  assign event_now = dut.u_frame.event_reg;
  assign stb_reg = {
    dut.u_sched.u_take.strobe_reg,
    dut.u_sched.u_rank.strobe_reg,
    dut.u_sched.u_load.strobe_reg,
    dut.u_sched.u_met.strobe_reg
  };
  assign stb_tag = {
    dut.u_sched.u_take.tag_reg,
    dut.u_sched.u_rank.tag_reg,
    dut.u_sched.u_load.tag_reg,
    dut.u_sched.u_met.tag_reg
  };
  assign ring_bx = {
    dut.u_event.g_entry[3].bx_reg,
    dut.u_event.g_entry[2].bx_reg,
    dut.u_event.g_entry[1].bx_reg,
    dut.u_event.g_entry[0].bx_reg
  };
  assign ring_orbit = {
    dut.u_event.g_entry[3].orbit_reg,
    dut.u_event.g_entry[2].orbit_reg,
    dut.u_event.g_entry[1].orbit_reg,
    dut.u_event.g_entry[0].orbit_reg
  };
  assign ring_epoch = {
    dut.u_event.g_entry[3].epoch_reg,
    dut.u_event.g_entry[2].epoch_reg,
    dut.u_event.g_entry[1].epoch_reg,
    dut.u_event.g_entry[0].epoch_reg
  };
  assign ring_event = {
    dut.u_event.g_entry[3].event_reg,
    dut.u_event.g_entry[2].event_reg,
    dut.u_event.g_entry[1].event_reg,
    dut.u_event.g_entry[0].event_reg
  };

  // window state as the registers see it, resets up to the previous cycle
  logic       held;
  logic [1:0] slot;
  logic [1:0] entry;
  logic [7:0] ago;

  assign held  = busy_reg & hdr_reg & clean_reg;
  assign ago   = 8'((int'(age_reg) - 1) / FRAME);
  assign slot  = ago[1:0];
  assign entry = tag_reg[1:0];

  always_comb begin
    assert (!busy_reg || (age_reg >= 8'd1 && int'(age_reg) <= SPAN));

    if (armed_reg) begin
      // frame beat and history shape
      if (aligned_now) begin
        assert (int'(beat_now) < `TQJ_FRAME);
        assert (hist_valid_now[0]);
        for (int k = 1; k < HIST; k++) begin
          if (hist_valid_now[k]) assert (hist_valid_now[k-1]);
        end
      end else begin
        assert (beat_now == 6'd0);
        assert (hist_valid_now == '0);
      end

      // each strobe register holds the decode of the state it was loaded for
      for (int s = 0; s < NSTB; s++) begin
        assert (stb_reg[s] == (hist_valid_now[SLOT[s]] && int'(beat_now) == PHASE[s]));
        if (stb_reg[s]) assert (stb_tag[s] == hist_now[SLOT[s]]);
      end

      // the watched event sits in the history at its own age
      if (held) begin
        assert (aligned_now);
        assert (int'(beat_now) == int'(age_reg) % FRAME);
        assert (hist_valid_now[slot]);
        assert (hist_now[slot] == tag_reg);
        assert (event_now == event_reg + 32'(ago));
        if (int'(age_reg) <= D_RANK) begin
          assert (ring_bx[entry] == bx_reg);
          assert (ring_orbit[entry] == orbit_reg);
          assert (ring_epoch[entry] == tag_reg[`TQJ_TAG_EPOCH]);
          assert (ring_event[entry] == event_reg);
        end
        if (int'(age_reg) == D_RANK + 1) begin
          assert (os_hinfo[`TQJ_HINFO_EVNUM] == event_reg);
          assert (os_hinfo[`TQJ_HINFO_EPOCH] == tag_reg[`TQJ_TAG_EPOCH]);
          assert (os_hinfo[`TQJ_HINFO_BX] == bx_reg);
          assert (os_hinfo[`TQJ_HINFO_ORBIT] == orbit_reg);
        end
      end

      // and no other event holds that age
      if (busy_reg && !held && aligned_now && int'(beat_now) == int'(age_reg) % FRAME)
        assert (!hist_valid_now[slot]);

      // tags in the history follow the event number
      for (int k = 0; k < HIST; k++) begin
        if (hist_valid_now[k]) assert (hist_now[k][`TQJ_TAG_EV] == event_now[`TQJ_TAG_EV] - 8'(k));
      end
    end
  end

  // A window reaching the output stage is past the depth that cover mode
  // finishes in, so only its start is covered here.
  always_comb begin
    cover (window && live && age == 8'd2);
    cover (window && event_hdr && !clean_reg && age == 8'd2);
  end

endmodule
