// =============================================================================
// tq_jm_outsort_frame_fv.sv : formal harness for the output frame
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_outsort_frame_fv (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            os_rank,
    input logic [        `TQJ_HINFO_W-1:0] os_hinfo,
    input logic [          `TQJ_CFG_W-1:0] cfg_bank0,
    input logic [          `TQJ_CFG_W-1:0] cfg_bank1,
    input logic [`TQJ_NJET*`TQJ_JET_W-1:0] cone_jets,
    input logic                            cone_trunc,
    input logic [         `TQJ_METR_W-1:0] met_result
);

  localparam int NJET = `TQJ_NJET;
  localparam int JET_W = `TQJ_JET_W;
  localparam int HDR = `TQJ_LATENCY - `TQJ_T_RANK;
  localparam int LAST = `TQJ_OBEAT_MAG;
  localparam int DEPTH = HDR + LAST + 1;
  localparam int GAP_W = 6;

  logic        m_jet_tvalid;
  logic [63:0] m_jet_tdata;
  logic        m_jet_tlast;
  logic        m_jet_tuser;
  logic        os_stat_jet_trunc;
  logic        os_stat_jet_sat;
  logic        os_stat_met_sat;

  tq_jm_outsort dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .os_rank          (os_rank),
      .os_hinfo         (os_hinfo),
      .cfg_bank0        (cfg_bank0),
      .cfg_bank1        (cfg_bank1),
      .cone_jets        (cone_jets),
      .cone_trunc       (cone_trunc),
      .met_result       (met_result),
      .m_jet_tvalid     (m_jet_tvalid),
      .m_jet_tdata      (m_jet_tdata),
      .m_jet_tlast      (m_jet_tlast),
      .m_jet_tuser      (m_jet_tuser),
      .os_stat_jet_trunc(os_stat_jet_trunc),
      .os_stat_jet_sat  (os_stat_jet_sat),
      .os_stat_met_sat  (os_stat_met_sat)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset on the first cycle, later resets free.  os_rank comes at least a
  // frame apart, as the scheduler issues it.
  logic             init = 1'b1;
  logic [GAP_W-1:0] gap_reg;

  always_ff @(posedge clk) begin
    init    <= 1'b0;
    gap_reg <= os_rank ? GAP_W'(1) : (&gap_reg ? gap_reg : gap_reg + 1'b1);
  end

  always_comb begin
    if (init) assume (!rst_n);
    if (int'(gap_reg) < `TQJ_FRAME) assume (!os_rank);
  end

  // ===========================================================================
  // Jets of the last os_rank and their reference order
  // ===========================================================================
  logic [     DEPTH-1:0] hist_reg;
  logic [NJET*JET_W-1:0] jets_reg;
  logic [`TQJ_JPT_W-1:0] thr_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) hist_reg <= '0;
    else hist_reg <= {hist_reg[DEPTH-2:0], os_rank};
    if (os_rank) begin
      jets_reg <= cone_jets;
      thr_reg  <= os_hinfo[`TQJ_HINFO_EPOCH] ? cfg_bank1[`TQJ_CFG_JET_THR] :
          cfg_bank0[`TQJ_CFG_JET_THR];
    end
  end

  function automatic logic [JET_W-1:0] jet(int a);
    return jets_reg[a*JET_W+:JET_W];
  endfunction

  function automatic logic exists(int a);
    logic [JET_W-1:0] j = jet(a);
    return j[`TQJ_JET_VALID];
  endfunction

  function automatic logic [`TQJ_JPT_W-1:0] pt(int a);
    logic [JET_W-1:0] j = jet(a);
    return j[`TQJ_JET_PT];
  endfunction

  function automatic logic [63:0] word(int a);
    logic [JET_W-1:0] j = jet(a);
    word = '0;
    word[`TQJ_OJET_PT] = j[`TQJ_JET_PT];
    word[`TQJ_OJET_ETA] = j[`TQJ_JET_ETA];
    word[`TQJ_OJET_PHI] = j[`TQJ_JET_PHI];
    word[`TQJ_OJET_NCONST] = j[`TQJ_JET_NCONST];
  endfunction

  function automatic logic beats(int a, int b);
    if (exists(a) != exists(b)) return exists(a);
    if (exists(a) && pt(a) != pt(b)) return pt(a) > pt(b);
    return a < b;
  endfunction

  logic [NJET-1:0][31:0] exp_rank;
  logic [NJET-1:0][63:0] exp_word;

  always_comb begin
    exp_word = '0;
    for (int a = 0; a < NJET; a++) begin
      exp_rank[a] = 0;
      for (int b = 0; b < NJET; b++) if (b != a && beats(b, a)) exp_rank[a] = exp_rank[a] + 1;
    end
    for (int a = 0; a < NJET; a++) begin
      if (exists(a) && pt(a) >= thr_reg) exp_word[exp_rank[a]] = word(a);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Beat b of the frame is on hist_reg[HDR - 1 + b].
  always_comb begin
    if (!init) begin
      assert (m_jet_tuser == hist_reg[HDR-1]);
      assert (m_jet_tvalid == |hist_reg[HDR-1+:LAST+1]);
      assert (m_jet_tlast == hist_reg[HDR-1+LAST]);
      if (!m_jet_tvalid) assert (m_jet_tdata == 0);

      // each shown jet on the beat of its rank, null words elsewhere
      for (int q = 0; q < `TQJ_NJET_FRAME; q++) begin
        if (hist_reg[HDR+q]) begin
          if (q < NJET)
            assert (m_jet_tdata == exp_word[q]);
            else assert (m_jet_tdata == 0);
        end
      end
    end
  end

  always_comb begin
    if (!init) begin
      cover (hist_reg[HDR+NJET-1] && m_jet_tdata != 0 && exp_rank[0] == NJET - 1);
      cover (hist_reg[HDR-1+LAST] && m_jet_tlast);
    end
  end

endmodule
