// =============================================================================
// tq_jm_outsort.v : jet ranking, threshold and output frame
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_outsort (
    input wire clk,
    input wire rst_n,

    // results of the event, sampled on os_rank; only JET_THR is read here
    input wire                            os_rank,
    input wire [        `TQJ_HINFO_W-1:0] os_hinfo,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [          `TQJ_CFG_W-1:0] cfg_bank0,
    input wire [          `TQJ_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`TQJ_NJET*`TQJ_JET_W-1:0] cone_jets,
    input wire                            cone_trunc,
    input wire [         `TQJ_METR_W-1:0] met_result,

    // output stream and status
    output wire        m_jet_tvalid,
    output wire [63:0] m_jet_tdata,
    output wire        m_jet_tlast,
    output wire        m_jet_tuser,
    output wire        os_stat_jet_trunc,
    output wire        os_stat_jet_sat,
    output wire        os_stat_met_sat
);

  localparam NJET = `TQJ_NJET;
  localparam JET_W = `TQJ_JET_W;
  localparam KEY_W = `TQJ_JPT_W;
  localparam RANK_W = (NJET > 1) ? $clog2(NJET) : 1;
  localparam WORD_W = 64;
  localparam BEAT_W = 4;

  localparam [BEAT_W-1:0] BEAT_JET0 = `TQJ_OBEAT_JET0;
  localparam [BEAT_W-1:0] BEAT_PXY = `TQJ_OBEAT_PXY;
  localparam [BEAT_W-1:0] BEAT_MAG = `TQJ_OBEAT_MAG;

  // ===========================================================================
  // Capture
  // ===========================================================================
  // The engine of this event is reloaded on the next cycle, so everything is
  // taken on os_rank and held until the next one.
  reg  [  NJET*JET_W-1:0] jet_reg;
  reg                     trunc_reg;
  reg  [ `TQJ_METR_W-1:0] met_reg;
  reg  [`TQJ_HINFO_W-1:0] hinfo_reg;
  reg  [  `TQJ_JPT_W-1:0] thr_reg;
  reg                     cap_valid_reg;
  wire [  `TQJ_JPT_W-1:0] thr;

  assign thr = os_hinfo[`TQJ_HINFO_EPOCH] ? cfg_bank1[`TQJ_CFG_JET_THR] :
      cfg_bank0[`TQJ_CFG_JET_THR];

  always @(posedge clk) begin
    if (os_rank) begin
      jet_reg   <= cone_jets;
      trunc_reg <= cone_trunc;
      met_reg   <= met_result;
      hinfo_reg <= os_hinfo;
      thr_reg   <= thr;
    end
  end

  // ===========================================================================
  // Jet keys, flags and words
  // ===========================================================================
  wire [       NJET-1:0] exist;
  wire [ NJET*KEY_W-1:0] key;
  wire [       NJET-1:0] shown;
  wire [       NJET-1:0] sat;
  wire [NJET*WORD_W-1:0] jet_word;
  reg  [       NJET-1:0] shown_reg;
  reg                    jet_sat_reg;

  genvar a;
  generate
    for (a = 0; a < NJET; a = a + 1) begin : g_jet
      wire [ JET_W-1:0] jet;
      reg  [WORD_W-1:0] word;

      assign jet = jet_reg[a*JET_W+:JET_W];
      assign exist[a] = jet[`TQJ_JET_VALID];
      assign key[a*KEY_W+:KEY_W] = jet[`TQJ_JET_PT];
      assign shown[a] = jet[`TQJ_JET_VALID] & (jet[`TQJ_JET_PT] >= thr_reg);
      assign sat[a] = jet[`TQJ_JET_VALID] & jet[`TQJ_JET_SAT];

      // output layout
      always @* begin
        word                   = {WORD_W{1'b0}};
        word[`TQJ_OJET_PT]     = jet[`TQJ_JET_PT];
        word[`TQJ_OJET_ETA]    = jet[`TQJ_JET_ETA];
        word[`TQJ_OJET_PHI]    = jet[`TQJ_JET_PHI];
        word[`TQJ_OJET_NCONST] = jet[`TQJ_JET_NCONST];
      end

      assign jet_word[a*WORD_W+:WORD_W] = word;
    end
  endgenerate

  always @(posedge clk) begin
    if (cap_valid_reg) begin
      shown_reg   <= shown;
      jet_sat_reg <= |sat;
    end
  end

  // ===========================================================================
  // Ranking
  // ===========================================================================
  wire                   rank_done;
  wire [NJET*RANK_W-1:0] rank;

  tq_jm_outsort_rank #(
      .NJET  (NJET),
      .KEY_W (KEY_W),
      .RANK_W(RANK_W)
  ) u_rank (
      .clk  (clk),
      .rst_n(rst_n),
      .start(cap_valid_reg),
      .exist(exist),
      .key  (key),
      .done (rank_done),
      .rank (rank)
  );

  // ===========================================================================
  // Beat select
  // ===========================================================================
  // Row q holds the jet of rank q when it is shown, so a row selects at most
  // one jet and an empty row gives a null word.
  reg [NJET*NJET-1:0] select_reg;

  genvar q;
  generate
    for (q = 0; q < NJET; q = q + 1) begin : g_row
      localparam [RANK_W-1:0] RANK = q;
      for (a = 0; a < NJET; a = a + 1) begin : g_col
        always @(posedge clk) begin
          if (rank_done) begin
            select_reg[q*NJET+a] <= shown_reg[a] & (rank[a*RANK_W+:RANK_W] == RANK);
          end
        end
      end
    end
  endgenerate

  reg [NJET*WORD_W-1:0] beat_jet_reg;
  reg                   select_valid_reg;

  generate
    for (q = 0; q < NJET; q = q + 1) begin : g_mux
      reg     [WORD_W-1:0] pick;
      integer              n;

      always @* begin
        pick = {WORD_W{1'b0}};
        for (n = 0; n < NJET; n = n + 1) begin
          pick = pick | ({WORD_W{select_reg[q*NJET+n]}} & jet_word[n*WORD_W+:WORD_W]);
        end
      end

      always @(posedge clk) begin
        if (select_valid_reg) begin
          beat_jet_reg[q*WORD_W+:WORD_W] <= pick;
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Header and missing-energy words
  // ===========================================================================
  reg [WORD_W-1:0] hdr_word;
  reg [WORD_W-1:0] pxy_word;
  reg [WORD_W-1:0] mag_word;

  always @* begin
    hdr_word                      = {WORD_W{1'b0}};
    hdr_word[`TQJ_OHDR_BX]        = hinfo_reg[`TQJ_HINFO_BX];
    hdr_word[`TQJ_OHDR_ORBIT]     = hinfo_reg[`TQJ_HINFO_ORBIT];
    hdr_word[`TQJ_OHDR_VTX_MISS]  = hinfo_reg[`TQJ_HINFO_VTX_MISS];
    hdr_word[`TQJ_OHDR_IN_TRUNC]  = hinfo_reg[`TQJ_HINFO_IN_TRUNC];
    hdr_word[`TQJ_OHDR_LINK_ERR]  = hinfo_reg[`TQJ_HINFO_LINK_ERR];
    hdr_word[`TQJ_OHDR_EPOCH]     = hinfo_reg[`TQJ_HINFO_EPOCH];
    hdr_word[`TQJ_OHDR_PROTO_ERR] = hinfo_reg[`TQJ_HINFO_PROTO];
    hdr_word[`TQJ_OHDR_ALIGN_ERR] = hinfo_reg[`TQJ_HINFO_ALIGN];
    hdr_word[`TQJ_OHDR_JET_TRUNC] = trunc_reg;
    hdr_word[`TQJ_OHDR_JET_SAT]   = jet_sat_reg;
    hdr_word[`TQJ_OHDR_MET_SAT]   = met_reg[`TQJ_METR_SAT];
    hdr_word[`TQJ_OHDR_EVNUM]     = hinfo_reg[`TQJ_HINFO_EVNUM];
  end

  always @* begin
    pxy_word                  = {WORD_W{1'b0}};
    pxy_word[`TQJ_OMET_PX]    = met_reg[`TQJ_METR_PX];
    pxy_word[`TQJ_OMET_PY]    = met_reg[`TQJ_METR_PY];
    mag_word                  = {WORD_W{1'b0}};
    mag_word[`TQJ_OMET_MAG]   = met_reg[`TQJ_METR_MAG];
    mag_word[`TQJ_OMET_PHI]   = met_reg[`TQJ_METR_PHI];
    mag_word[`TQJ_OMET_SUMET] = met_reg[`TQJ_METR_SUMET];
  end

  // ===========================================================================
  // Stage strobes
  // ===========================================================================
  reg hdr_go_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_valid_reg    <= 1'b0;
      select_valid_reg <= 1'b0;
      hdr_go_reg       <= 1'b0;
    end else begin
      cap_valid_reg    <= os_rank;
      select_valid_reg <= rank_done;
      hdr_go_reg       <= select_valid_reg;
    end
  end

  // ===========================================================================
  // Beat read
  // ===========================================================================
  reg     [BEAT_W-1:0] beat_reg;
  reg                  frame_active_reg;
  wire    [  NJET-1:0] jet_hit;
  reg     [WORD_W-1:0] beat_word;
  integer              m;

  generate
    for (q = 0; q < NJET; q = q + 1) begin : g_hit
      localparam [BEAT_W-1:0] BEAT = BEAT_JET0 + q;
      assign jet_hit[q] = (beat_reg == BEAT);
    end
  endgenerate

  always @* begin
    beat_word = {WORD_W{1'b0}};
    for (m = 0; m < NJET; m = m + 1) begin
      beat_word = beat_word | ({WORD_W{jet_hit[m]}} & beat_jet_reg[m*WORD_W+:WORD_W]);
    end
    if (beat_reg == BEAT_PXY) beat_word = pxy_word;
    if (beat_reg == BEAT_MAG) beat_word = mag_word;
  end

  // ===========================================================================
  // Stream registers
  // ===========================================================================
  reg              tvalid_reg;
  reg [WORD_W-1:0] tdata_reg;
  reg              tlast_reg;
  reg              tuser_reg;
  reg              stat_trunc_reg;
  reg              stat_jet_sat_reg;
  reg              stat_met_sat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_active_reg <= 1'b0;
      beat_reg         <= {BEAT_W{1'b0}};
      tvalid_reg       <= 1'b0;
      tdata_reg        <= {WORD_W{1'b0}};
      tlast_reg        <= 1'b0;
      tuser_reg        <= 1'b0;
      stat_trunc_reg   <= 1'b0;
      stat_jet_sat_reg <= 1'b0;
      stat_met_sat_reg <= 1'b0;
    end else if (hdr_go_reg) begin
      frame_active_reg <= 1'b1;
      beat_reg         <= BEAT_JET0;
      tvalid_reg       <= 1'b1;
      tdata_reg        <= hdr_word;
      tlast_reg        <= 1'b0;
      tuser_reg        <= 1'b1;
      stat_trunc_reg   <= trunc_reg;
      stat_jet_sat_reg <= jet_sat_reg;
      stat_met_sat_reg <= met_reg[`TQJ_METR_SAT];
    end else begin
      frame_active_reg <= frame_active_reg & (beat_reg != BEAT_MAG);
      beat_reg         <= frame_active_reg ? beat_reg + 1'b1 : {BEAT_W{1'b0}};
      tvalid_reg       <= frame_active_reg;
      tdata_reg        <= frame_active_reg ? beat_word : {WORD_W{1'b0}};
      tlast_reg        <= frame_active_reg & (beat_reg == BEAT_MAG);
      tuser_reg        <= 1'b0;
      stat_trunc_reg   <= 1'b0;
      stat_jet_sat_reg <= 1'b0;
      stat_met_sat_reg <= 1'b0;
    end
  end

  assign m_jet_tvalid      = tvalid_reg;
  assign m_jet_tdata       = tdata_reg;
  assign m_jet_tlast       = tlast_reg;
  assign m_jet_tuser       = tuser_reg;
  assign os_stat_jet_trunc = stat_trunc_reg;
  assign os_stat_jet_sat   = stat_jet_sat_reg;
  assign os_stat_met_sat   = stat_met_sat_reg;

endmodule
