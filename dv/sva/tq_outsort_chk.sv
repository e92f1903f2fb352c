// =============================================================================
// tq_outsort_chk.sv : tq_outsort and ranking core assertions
// =============================================================================
`include "tq_defs.vh"

// =============================================================================
// Ranking core
// =============================================================================
module tq_outsort_rank_chk #(
    parameter NCAND     = 49,
    parameter NSLOT     = 18,
    parameter NLANE     = 3,
    parameter NREF      = 7,
    parameter NSTEP_MIN = 1,
    parameter KEY_W     = 14,
    parameter DATA_W    = 35,
    parameter META_W    = 4,
    parameter GROUP_W   = 3
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       start,
    input logic [          NCAND-1:0] elig_in,
    input logic [    NCAND*KEY_W-1:0] key_in,
    input logic [   NCAND*DATA_W-1:0] data_in,
    input logic [         META_W-1:0] meta_in,
    input logic [        GROUP_W-1:0] group,
    input logic                       done,
    input logic [          NCAND-1:0] elig_out,
    input logic [    NCAND*KEY_W-1:0] key_out,
    input logic [   NCAND*DATA_W-1:0] data_out,
    input logic [         META_W-1:0] meta_out,
    input logic [    NLANE*NCAND-1:0] lane_sel,
    input logic [          NLANE-1:0] lane_valid,
    input logic [$clog2(NCAND+1)-1:0] trunc
);

  localparam int NSTEP_CAND = (NCAND + NREF - 1) / NREF;
  localparam int NSTEP = (NSTEP_CAND > NSTEP_MIN) ? NSTEP_CAND : NSTEP_MIN;
  localparam int LAT = NSTEP + 2;
  localparam int CNT_W = $clog2(NCAND + 1);
  localparam int NGROUP = NSLOT / NLANE;
  localparam int GAP_W = 8;

  // starts since reset, delayed to the done cycle
  logic [  LAT-1:0] start_hist_reg;
  logic [GAP_W-1:0] gap_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_hist_reg <= '0;
      gap_reg        <= '1;
    end else begin
      start_hist_reg <= {start_hist_reg[LAT-2:0], start};
      gap_reg        <= start ? GAP_W'(1) : (&gap_reg ? gap_reg : gap_reg + 1'b1);
    end
  end

  // ranks are held from done until the next region finishes
  logic held_reg;
  logic held;

  always_ff @(posedge clk) begin
    if (!rst_n) held_reg <= 1'b0;
    else if (done) held_reg <= 1'b1;
  end

  assign held = done || held_reg;

  // reference ranks from the ranked copy
  logic [NCAND-1:0][CNT_W-1:0] ref_rank;
  logic [CNT_W-1:0] ref_count;
  logic [NLANE*NCAND-1:0] ref_sel;
  logic [CNT_W-1:0] col_count[NCAND];
  int group_base;

  always_comb begin
    group_base = int'(group) * NLANE;
    ref_count  = '0;
    for (int a = 0; a < NCAND; a++) begin
      ref_rank[a] = '0;
      ref_count += CNT_W'(elig_out[a]);
      for (int b = 0; b < NCAND; b++) begin
        if (elig_out[b] && (key_out[b*KEY_W+:KEY_W] > key_out[a*KEY_W+:KEY_W] ||
            (key_out[b*KEY_W+:KEY_W] == key_out[a*KEY_W+:KEY_W] && b < a)))
          ref_rank[a] += 1'b1;
      end
    end
    for (int i = 0; i < NLANE; i++)
    for (int a = 0; a < NCAND; a++)
    ref_sel[i*NCAND+a] = elig_out[a] && (int'(ref_rank[a]) == group_base + i);
    for (int a = 0; a < NCAND; a++) begin
      col_count[a] = '0;
      for (int i = 0; i < NLANE; i++) col_count[a] += CNT_W'(lane_sel[i*NCAND+a]);
    end
  end

  // pT of each lane, and of the last lane of the group picked a cycle ago
  logic [NLANE-1:0][KEY_W-1:0] lane_key;
  logic [KEY_W-1:0] prev_key_reg;
  logic [GROUP_W-1:0] prev_group_reg;
  logic prev_held_reg;

  always_comb begin
    for (int i = 0; i < NLANE; i++) begin
      lane_key[i] = '0;
      for (int a = 0; a < NCAND; a++)
      if (lane_sel[i*NCAND+a]) lane_key[i] |= key_out[a*KEY_W+:KEY_W];
    end
  end

  always_ff @(posedge clk) begin
    prev_key_reg   <= lane_key[NLANE-1];
    prev_group_reg <= group;
    prev_held_reg  <= held_reg && !done;
  end

  // -------------------------------------------------------------------------
  // Schedule and latency
  // -------------------------------------------------------------------------
  a_start_gap :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> int'(gap_reg) > NSTEP);

  a_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n) done == start_hist_reg[LAT-1]);

  a_carry :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> key_out == $past(
      key_in, LAT
  ) && elig_out == $past(
      elig_in, LAT
  ) && data_out == $past(
      data_in, LAT
  ) && meta_out == $past(
      meta_in, LAT
  ));

  // -------------------------------------------------------------------------
  // Slots, one group at a time
  // -------------------------------------------------------------------------
  a_rank_exact :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> lane_sel == ref_sel);

  a_trunc :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> int'(trunc) == (int'(ref_count) > NSLOT ? int'(ref_count) - NSLOT : 0));

  a_group_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_reg && !done && int'(group) > 0 && int'(group) < NGROUP &&
    prev_held_reg && prev_group_reg == group - 1'b1 && lane_valid[0] |->
      prev_key_reg >= lane_key[0]);

  genvar s;
  genvar a;
  generate
    for (s = 0; s < NLANE; s++) begin : g_slot
      a_row_once :
      assert property (@(posedge clk) disable iff (!rst_n) held |-> $onehot0(
          lane_sel[s*NCAND+:NCAND]
      ));
      a_slot_filled :
      assert property (@(posedge clk) disable iff (!rst_n)
        held |-> lane_valid[s] == (group_base + s < ref_count));
      if (s > 0) begin : g_order
        a_pt_order :
        assert property (@(posedge clk) disable iff (!rst_n)
          held && lane_valid[s] |-> lane_key[s-1] >= lane_key[s]);
      end
    end
    for (a = 0; a < NCAND; a++) begin : g_cand
      a_once_or_truncated :
      assert property (@(posedge clk) disable iff (!rst_n)
        held && int'(group) < NGROUP |-> col_count[a] == CNT_W'(elig_out[a] &&
          int'(ref_rank[a]) >= group_base && int'(ref_rank[a]) < group_base + NLANE));
    end
  endgenerate

endmodule

bind tq_outsort_rank tq_outsort_rank_chk #(
    .NCAND    (NCAND),
    .NSLOT    (NSLOT),
    .NLANE    (NLANE),
    .NREF     (NREF),
    .NSTEP_MIN(NSTEP_MIN),
    .KEY_W    (KEY_W),
    .DATA_W   (DATA_W),
    .META_W   (META_W),
    .GROUP_W  (GROUP_W)
) u_rank_chk (.*);

// =============================================================================
// Output frame
// =============================================================================
module tq_outsort_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    out_start,
    input logic [`TQ_REGION_W-1:0] out_region,
    input logic [   `TQ_TAG_W-1:0] out_tag,
    input logic                    out_hdr_valid,
    input logic                    out_stat_valid,
    input logic                    m_pf0_tvalid,
    input logic [            63:0] m_pf0_tdata,
    input logic                    m_pf0_tlast,
    input logic                    m_pf0_tuser,
    input logic                    m_pf1_tvalid,
    input logic [            63:0] m_pf1_tdata,
    input logic                    m_pf1_tlast,
    input logic                    m_pf1_tuser,
    input logic                    m_pf2_tvalid,
    input logic [            63:0] m_pf2_tdata,
    input logic                    m_pf2_tlast,
    input logic                    m_pf2_tuser,
    input logic                    read_data,
    input logic [`TQ_REGION_W-1:0] read_region,
    input logic [`TQ_REGION_W-1:0] rd_region
);

  localparam int STAT_LAT = 9;
  localparam int FRAME = `TQ_FRAME;
  localparam int LAST_BEAT = 46;
  localparam int REGION_CYC = `TQ_REGION_CYC;
  localparam int AGE_W = 8;

  // cycles since the last output header, and since each start
  logic                seen_reg;
  logic [   AGE_W-1:0] age_reg;
  logic [STAT_LAT-1:0] start_hist_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_reg       <= 1'b0;
      age_reg        <= '0;
      start_hist_reg <= '0;
    end else begin
      start_hist_reg <= {start_hist_reg[STAT_LAT-2:0], out_start};
      if (m_pf0_tuser) begin
        seen_reg <= 1'b1;
        age_reg  <= AGE_W'(1);
      end else if (!(&age_reg)) begin
        age_reg <= age_reg + 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Streams move together
  // -------------------------------------------------------------------------
  a_streams_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_pf1_tvalid == m_pf0_tvalid && m_pf2_tvalid == m_pf0_tvalid &&
    m_pf1_tlast == m_pf0_tlast && m_pf2_tlast == m_pf0_tlast &&
    m_pf1_tuser == m_pf0_tuser && m_pf2_tuser == m_pf0_tuser);

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    !m_pf0_tvalid |-> m_pf0_tdata == 0 && m_pf1_tdata == 0 && m_pf2_tdata == 0 &&
                      !m_pf0_tlast && !m_pf0_tuser);

  // -------------------------------------------------------------------------
  // Frame shape
  // -------------------------------------------------------------------------
  a_header_latency :
  assert property (@(posedge clk) disable iff (!rst_n) m_pf0_tuser == $past(out_hdr_valid));

  a_header_period :
  assert property (@(posedge clk) disable iff (!rst_n) m_pf0_tuser |-> !seen_reg || int'(age_reg) >= FRAME);

  a_tlast_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_pf0_tlast |-> seen_reg && int'(age_reg) == LAST_BEAT);

  a_valid_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_pf0_tvalid && !m_pf0_tuser |->
      seen_reg && int'(age_reg) >= 1 && int'(age_reg) <= LAST_BEAT &&
      (int'(age_reg) - 1) % REGION_CYC < `TQ_NOUT / 3);

  a_beat_region :
  assert property (@(posedge clk) disable iff (!rst_n) read_data |-> rd_region == read_region);

  // -------------------------------------------------------------------------
  // Regions in, status out
  // -------------------------------------------------------------------------
  a_region_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_start && out_region != 0 |-> $past(
      out_start, REGION_CYC
  ) && $past(
      out_region, REGION_CYC
  ) == out_region - 1 && $past(
      out_tag, REGION_CYC
  ) == out_tag);

  a_stat_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_stat_valid == start_hist_reg[STAT_LAT-1]);

endmodule

bind tq_outsort tq_outsort_chk u_chk (.*);
