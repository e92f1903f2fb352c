// =============================================================================
// tq_outsort_chk.sv : tq_outsort and ranking core assertions
// =============================================================================
`include "tq_defs.vh"

// =============================================================================
// Ranking core
// =============================================================================
module tq_outsort_rank_chk #(
    parameter NCAND  = 49,
    parameter NSLOT  = 18,
    parameter NREF   = 7,
    parameter KEY_W  = 14,
    parameter DATA_W = 35,
    parameter META_W = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       start,
    input logic [          NCAND-1:0] elig_in,
    input logic [    NCAND*KEY_W-1:0] key_in,
    input logic [   NCAND*DATA_W-1:0] data_in,
    input logic [         META_W-1:0] meta_in,
    input logic                       done,
    input logic [          NCAND-1:0] elig_out,
    input logic [    NCAND*KEY_W-1:0] key_out,
    input logic [   NCAND*DATA_W-1:0] data_out,
    input logic [         META_W-1:0] meta_out,
    input logic [    NSLOT*NCAND-1:0] slot_sel,
    input logic [          NSLOT-1:0] slot_valid,
    input logic [$clog2(NCAND+1)-1:0] trunc
);

  localparam int NSTEP = (NCAND + NREF - 1) / NREF;
  localparam int LAT = NSTEP + 2;
  localparam int CNT_W = $clog2(NCAND + 1);

  // starts since reset, delayed to the done cycle
  logic [LAT-1:0] start_hist;
  logic [    7:0] gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_hist <= '0;
      gap        <= 8'hff;
    end else begin
      start_hist <= {start_hist[LAT-2:0], start};
      gap        <= start ? 8'd1 : (gap == 8'hff ? gap : gap + 8'd1);
    end
  end

  // reference ranks from the ranked copy
  logic [NCAND-1:0][CNT_W-1:0] ref_rank;
  logic [CNT_W-1:0] ref_count;
  logic [NSLOT*NCAND-1:0] ref_sel;
  logic [CNT_W-1:0] col_count[NCAND];

  always_comb begin
    ref_count = '0;
    for (int a = 0; a < NCAND; a++) begin
      ref_rank[a] = '0;
      ref_count += CNT_W'(elig_out[a]);
      for (int b = 0; b < NCAND; b++) begin
        if (elig_out[b] && (key_out[b*KEY_W+:KEY_W] > key_out[a*KEY_W+:KEY_W] ||
            (key_out[b*KEY_W+:KEY_W] == key_out[a*KEY_W+:KEY_W] && b < a)))
          ref_rank[a] += 1'b1;
      end
    end
    for (int s = 0; s < NSLOT; s++)
    for (int a = 0; a < NCAND; a++) ref_sel[s*NCAND+a] = elig_out[a] && (int'(ref_rank[a]) == s);
    for (int a = 0; a < NCAND; a++) begin
      col_count[a] = '0;
      for (int s = 0; s < NSLOT; s++) col_count[a] += CNT_W'(slot_sel[s*NCAND+a]);
    end
  end

  // pT of each slot
  logic [NSLOT-1:0][KEY_W-1:0] slot_key;

  always_comb begin
    for (int s = 0; s < NSLOT; s++) begin
      slot_key[s] = '0;
      for (int a = 0; a < NCAND; a++)
      if (slot_sel[s*NCAND+a]) slot_key[s] |= key_out[a*KEY_W+:KEY_W];
    end
  end

  // -------------------------------------------------------------------------
  // Schedule and latency
  // -------------------------------------------------------------------------
  a_start_gap :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> int'(gap) > NSTEP);

  a_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n) done == start_hist[LAT-1]);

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
  // Slots
  // -------------------------------------------------------------------------
  a_rank_exact :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> slot_sel == ref_sel);

  a_trunc :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> trunc == (ref_count > NSLOT ? ref_count - NSLOT : 0));

  genvar s, a;
  generate
    for (s = 0; s < NSLOT; s++) begin : g_slot
      a_row_once :
      assert property (@(posedge clk) disable iff (!rst_n) done |-> $onehot0(
          slot_sel[s*NCAND+:NCAND]
      ));
      a_slot_filled :
      assert property (@(posedge clk) disable iff (!rst_n)
        done |-> slot_valid[s] == (s < ref_count));
      if (s > 0) begin : g_order
        a_pt_order :
        assert property (@(posedge clk) disable iff (!rst_n)
          done && slot_valid[s] |-> slot_key[s-1] >= slot_key[s]);
      end
    end
    for (a = 0; a < NCAND; a++) begin : g_cand
      a_once_or_truncated :
      assert property (@(posedge clk) disable iff (!rst_n)
        done |-> col_count[a] == CNT_W'(elig_out[a] && int'(ref_rank[a]) < NSLOT));
    end
  endgenerate

endmodule

bind tq_outsort_rank tq_outsort_rank_chk #(
    .NCAND (NCAND),
    .NSLOT (NSLOT),
    .NREF  (NREF),
    .KEY_W (KEY_W),
    .DATA_W(DATA_W),
    .META_W(META_W)
) u_rank_chk (.*);

// =============================================================================
// Output frame
// =============================================================================
module tq_outsort_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        out_start,
    input logic [ 2:0] out_region,
    input logic [ 8:0] out_tag,
    input logic        out_hdr_valid,
    input logic        out_stat_valid,
    input logic        m_pf0_tvalid,
    input logic [63:0] m_pf0_tdata,
    input logic        m_pf0_tlast,
    input logic        m_pf0_tuser,
    input logic        m_pf1_tvalid,
    input logic [63:0] m_pf1_tdata,
    input logic        m_pf1_tlast,
    input logic        m_pf1_tuser,
    input logic        m_pf2_tvalid,
    input logic [63:0] m_pf2_tdata,
    input logic        m_pf2_tlast,
    input logic        m_pf2_tuser,
    input logic        seq_data,
    input logic [ 2:0] seq_region_reg,
    input logic [ 2:0] rd_region
);

  localparam int STAT_LAT = 9;
  localparam int FRAME = `TQ_FRAME;
  localparam int LAST_BEAT = 46;
  localparam int REGION_CYC = `TQ_REGION_CYC;

  // cycles since the last output header, and since each start
  logic                seen;
  logic [         7:0] age;
  logic [STAT_LAT-1:0] start_hist;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen       <= 1'b0;
      age        <= '0;
      start_hist <= '0;
    end else begin
      start_hist <= {start_hist[STAT_LAT-2:0], out_start};
      if (m_pf0_tuser) begin
        seen <= 1'b1;
        age  <= 8'd1;
      end else if (age != 8'hff) begin
        age <= age + 8'd1;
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
  assert property (@(posedge clk) disable iff (!rst_n) m_pf0_tuser |-> !seen || int'(age) >= FRAME);

  a_tlast_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_pf0_tlast |-> seen && int'(age) == LAST_BEAT);

  a_valid_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_pf0_tvalid && !m_pf0_tuser |->
      seen && age >= 8'd1 && int'(age) <= LAST_BEAT && ((age - 8'd1) % 8'd8) < 8'd6);

  a_beat_region :
  assert property (@(posedge clk) disable iff (!rst_n) seq_data |-> rd_region == seq_region_reg);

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
  assert property (@(posedge clk) disable iff (!rst_n) out_stat_valid == start_hist[STAT_LAT-1]);

endmodule

bind tq_outsort tq_outsort_chk u_chk (.*);
