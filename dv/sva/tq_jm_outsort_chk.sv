// =============================================================================
// tq_jm_outsort_chk.sv : tq_jm_outsort and ranking core assertions
// =============================================================================
`include "tq_jm_defs.vh"

// =============================================================================
// Ranking core
// =============================================================================
module tq_jm_outsort_rank_chk #(
    parameter int NJET   = 12,
    parameter int KEY_W  = 16,
    parameter int RANK_W = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   start,
    input logic [       NJET-1:0] exist,
    input logic [ NJET*KEY_W-1:0] key,
    input logic                   done,
    input logic [NJET*RANK_W-1:0] rank
);

  // verilog_format: off
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  // inputs of the start, delayed to its done cycle
  logic [1:0]            start_hist_reg;
  logic [NJET-1:0]       exist1_reg;
  logic [NJET-1:0]       exist2_reg;
  logic [NJET*KEY_W-1:0] key1_reg;
  logic [NJET*KEY_W-1:0] key2_reg;

  always_ff @(posedge clk) begin
    start_hist_reg <= rst_n ? {start_hist_reg[0], start} : 2'b00;
    exist1_reg     <= exist;
    exist2_reg     <= exist1_reg;
    key1_reg       <= key;
    key2_reg       <= key1_reg;
  end

  // a beats b, as the design specification ranks jets
  function automatic logic beats(int a, int b);
    logic [KEY_W-1:0] key_a;
    logic [KEY_W-1:0] key_b;
    key_a = key2_reg[a*KEY_W+:KEY_W];
    key_b = key2_reg[b*KEY_W+:KEY_W];
    if (exist2_reg[a] != exist2_reg[b]) return exist2_reg[a];
    if (exist2_reg[a] && key_a != key_b) return key_a > key_b;
    return a < b;
  endfunction

  logic [NJET-1:0][RANK_W-1:0] ref_rank;
  logic [NJET-1:0][NJET-1:0]   same_rank;

  always_comb begin
    for (int a = 0; a < NJET; a++) begin
      ref_rank[a] = '0;
      for (int b = 0; b < NJET; b++) if (b != a && beats(b, a)) ref_rank[a] += 1'b1;
    end
    for (int a = 0; a < NJET; a++)
      for (int b = 0; b < NJET; b++)
        same_rank[a][b] = (a != b) && rank[a*RANK_W+:RANK_W] == rank[b*RANK_W+:RANK_W];
  end

  a_done_latency :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      done == start_hist_reg[1]);

  a_rank_exact :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      done |-> rank == ref_rank);

  // no jet lost or duplicated: NJET distinct ranks below NJET
  a_rank_permutation :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      done |-> same_rank == '0);

  for (genvar a = 0; a < NJET; a++) begin : g_range
    a_rank_range :
    assert property (@(posedge clk) disable iff (!armed || !rst_n)
        done |-> int'(rank[a*RANK_W+:RANK_W]) < NJET);
  end
  // verilog_format: on

endmodule

bind tq_jm_outsort_rank tq_jm_outsort_rank_chk #(
    .NJET  (NJET),
    .KEY_W (KEY_W),
    .RANK_W(RANK_W)
) u_rank_chk (.*);

// =============================================================================
// Output frame
// =============================================================================
module tq_jm_outsort_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        os_rank,
    input logic        m_jet_tvalid,
    input logic [63:0] m_jet_tdata,
    input logic        m_jet_tlast,
    input logic        m_jet_tuser,
    input logic        os_stat_jet_trunc,
    input logic        os_stat_jet_sat,
    input logic        os_stat_met_sat
);

  // verilog_format: off
  localparam int FRAME   = `TQJ_FRAME;
  localparam int HDR_LAT = `TQJ_LATENCY - `TQJ_T_RANK;
  localparam int NJET    = `TQJ_NJET_FRAME;
  localparam int LAST    = `TQJ_OBEAT_MAG;
  localparam int AGE_W   = 8;

  logic armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  // os_rank history, cycles since the last header and since the last os_rank
  logic [HDR_LAT-1:0] rank_hist_reg;
  logic               hdr_seen_reg;
  logic [  AGE_W-1:0] age_reg;
  logic               rank_seen_reg;
  logic [  AGE_W-1:0] rank_age_reg;
  logic [       63:0] prev_data_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_hist_reg <= '0;
      hdr_seen_reg  <= 1'b0;
      age_reg       <= '0;
      rank_seen_reg <= 1'b0;
      rank_age_reg  <= '0;
    end else begin
      rank_hist_reg <= {rank_hist_reg[HDR_LAT-2:0], os_rank};
      if (m_jet_tuser) begin
        hdr_seen_reg <= 1'b1;
        age_reg      <= AGE_W'(1);
      end else if (!(&age_reg)) begin
        age_reg <= age_reg + 1'b1;
      end
      if (os_rank) begin
        rank_seen_reg <= 1'b1;
        rank_age_reg  <= AGE_W'(1);
      end else if (!(&rank_age_reg)) begin
        rank_age_reg <= rank_age_reg + 1'b1;
      end
    end
    prev_data_reg <= m_jet_tdata;
  end

  wire in_frame = hdr_seen_reg && int'(age_reg) >= 1 && int'(age_reg) <= LAST;
  wire jet_beat = hdr_seen_reg && int'(age_reg) >= 1 && int'(age_reg) <= NJET;

  // ===========================================================================
  // One frame per os_rank, one every 48 cycles
  // ===========================================================================
  a_rank_period :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      os_rank |-> !rank_seen_reg || int'(rank_age_reg) >= FRAME);

  a_header_latency :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      m_jet_tuser == rank_hist_reg[HDR_LAT-1]);

  a_header_period :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      m_jet_tuser |-> !hdr_seen_reg || int'(age_reg) >= FRAME);

  // ===========================================================================
  // Frame shape
  // ===========================================================================
  a_header_valid :
  assert property (@(posedge clk) disable iff (!armed)
      m_jet_tuser |-> m_jet_tvalid && !m_jet_tlast && m_jet_tdata[31:22] == 0);

  a_frame_beats :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      in_frame && !m_jet_tuser |-> m_jet_tvalid);

  a_valid_in_frame :
  assert property (@(posedge clk) disable iff (!armed)
      m_jet_tvalid && !m_jet_tuser |-> in_frame);

  a_tlast_beat :
  assert property (@(posedge clk) disable iff (!armed)
      m_jet_tlast |-> m_jet_tvalid && in_frame && int'(age_reg) == LAST);

  a_tlast_present :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      in_frame && int'(age_reg) == LAST && !m_jet_tuser |-> m_jet_tlast);

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!armed)
      !m_jet_tvalid |-> m_jet_tdata == 0 && !m_jet_tlast && !m_jet_tuser);

  a_word_spare_zero :
  assert property (@(posedge clk) disable iff (!armed)
      m_jet_tvalid && !m_jet_tuser && in_frame |->
        (jet_beat && m_jet_tdata[63:46] == 0) ||
        (int'(age_reg) == NJET + 1 && m_jet_tdata[63:32] == 0) ||
        (int'(age_reg) == LAST && m_jet_tdata[31:27] == 0 && m_jet_tdata[63:48] == 0));

  // ===========================================================================
  // Jets in pT order, null words last
  // ===========================================================================
  a_pt_order :
  assert property (@(posedge clk) disable iff (!armed)
      m_jet_tvalid && !m_jet_tuser && jet_beat && int'(age_reg) > 1 && m_jet_tdata != 0 |->
        prev_data_reg != 0 &&
        prev_data_reg[`TQJ_OJET_PT] >= m_jet_tdata[`TQJ_OJET_PT]);

  // ===========================================================================
  // Status pulses with the header
  // ===========================================================================
  a_stat_jet_trunc :
  assert property (@(posedge clk) disable iff (!armed)
      os_stat_jet_trunc == (m_jet_tuser && m_jet_tdata[`TQJ_OHDR_JET_TRUNC]));

  a_stat_jet_sat :
  assert property (@(posedge clk) disable iff (!armed)
      os_stat_jet_sat == (m_jet_tuser && m_jet_tdata[`TQJ_OHDR_JET_SAT]));

  a_stat_met_sat :
  assert property (@(posedge clk) disable iff (!armed)
      os_stat_met_sat == (m_jet_tuser && m_jet_tdata[`TQJ_OHDR_MET_SAT]));
  // verilog_format: on

endmodule

bind tq_jm_outsort tq_jm_outsort_chk u_chk (.*);
