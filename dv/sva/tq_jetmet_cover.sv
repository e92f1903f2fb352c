// =============================================================================
// tq_jetmet_cover.sv : tq_jetmet cover points of the test plan
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jetmet_cover (
    input wire clk,
    input wire aresetn,
    input wire presetn,

    input wire        s_pf0_tvalid,
    input wire [63:0] s_pf0_tdata,
    input wire        s_pf0_tlast,
    input wire        s_pf0_tuser,
    input wire        s_pf1_tvalid,
    input wire [63:0] s_pf1_tdata,
    input wire        s_pf1_tlast,
    input wire        s_pf1_tuser,
    input wire        s_pf2_tvalid,
    input wire [63:0] s_pf2_tdata,
    input wire        s_pf2_tlast,
    input wire        s_pf2_tuser,

    input wire        m_jet_tvalid,
    input wire [63:0] m_jet_tdata,
    input wire        m_jet_tuser,

    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [ 3:0] pstrb,
    input wire [31:0] prdata,
    input wire        pready,
    input wire        pslverr
);

  localparam [11:0] REG_CTRL = 12'h008;
  localparam [11:0] REG_COUNT = 12'h200;
  localparam [11:0] REG_SEED_THR = 12'h100;
  localparam [11:0] REG_ORBIT_LEN = 12'h110;
  localparam [10:0] PHI_MIN = 11'(-`TQJ_PHI_HALF);

  wire rst = !aresetn;

  // ===========================================================================
  // Port history
  // ===========================================================================
  // Checker state starts known without a reset, because the reset itself is
  // one of the events being covered.
  reg  aresetn_reg;
  reg  presetn_reg;
  reg  frame_seen_reg;
  reg  epoch_known_reg;
  reg  epoch_reg;

  initial begin
    aresetn_reg     = 1'b1;
    presetn_reg     = 1'b1;
    frame_seen_reg  = 1'b0;
    epoch_known_reg = 1'b0;
    epoch_reg       = 1'b0;
  end

  wire out_header = m_jet_tvalid && m_jet_tuser;

  always @(posedge clk) begin
    aresetn_reg <= aresetn;
    presetn_reg <= presetn;
    if (out_header) begin
      frame_seen_reg  <= 1'b1;
      epoch_known_reg <= 1'b1;
      epoch_reg       <= m_jet_tdata[`TQJ_OHDR_EPOCH];
    end
  end

  // output beat within the frame
  reg [5:0] out_beat_reg;
  always @(posedge clk) begin
    if (rst) out_beat_reg <= 6'd63;
    else if (out_header) out_beat_reg <= 6'd1;
    else if (out_beat_reg != 6'd63) out_beat_reg <= out_beat_reg + 6'd1;
  end

  // input beat, counted from the s_pf0 header
  wire in_header = s_pf0_tvalid && s_pf0_tuser;
  reg [5:0] in_beat_reg;
  always @(posedge clk) begin
    if (rst) in_beat_reg <= 6'd63;
    else if (in_header) in_beat_reg <= 6'd1;
    else if (in_beat_reg != 6'd63) in_beat_reg <= in_beat_reg + 6'd1;
  end

  wire in_frame = in_beat_reg >= 6'd1 && in_beat_reg <= 6'd47;
  wire in_candidate = in_frame && in_beat_reg[2:0] != 3'd7 && in_beat_reg[2:0] != 3'd0;
  wire any_tlast = s_pf0_tvalid && s_pf0_tlast || s_pf1_tvalid && s_pf1_tlast ||
      s_pf2_tvalid && s_pf2_tlast;

  // previous jet pT, for equal pT
  reg [`TQJ_JPT_W-1:0] jet_prev_reg;
  always @(posedge clk) jet_prev_reg <= m_jet_tdata[`TQJ_OJET_PT];

  wire jet_beat = m_jet_tvalid && out_beat_reg >= 6'd1 && out_beat_reg <= `TQJ_NJET_FRAME;
  wire jet_full = m_jet_tvalid && out_beat_reg == `TQJ_NJET_FRAME && m_jet_tdata != 64'd0;
  wire mag_beat = m_jet_tvalid && out_beat_reg == `TQJ_OBEAT_MAG;

  // APB
  wire [11:0] offset = {paddr[11:2], 2'b00};
  wire apb_done = psel && penable && pready;
  wire write_done = apb_done && pwrite;
  wire read_done = apb_done && !pwrite;
  wire setup = psel && !penable;

  function automatic count_read(input integer index);
    count_read = read_done && offset == REG_COUNT + 12'(4 * index) && prdata != 32'd0;
  endfunction

  // ===========================================================================
  // Output header flags
  // ===========================================================================
  c_jet_trunc :
  cover property (@(posedge clk) disable iff (rst) out_header && m_jet_tdata[`TQJ_OHDR_JET_TRUNC]);
  c_jet_sat :
  cover property (@(posedge clk) disable iff (rst) out_header && m_jet_tdata[`TQJ_OHDR_JET_SAT]);
  c_met_sat :
  cover property (@(posedge clk) disable iff (rst) out_header && m_jet_tdata[`TQJ_OHDR_MET_SAT]);
  c_hdr_align_err :
  cover property (@(posedge clk) disable iff (rst) out_header && m_jet_tdata[`TQJ_OHDR_ALIGN_ERR]);
  c_hdr_proto_err :
  cover property (@(posedge clk) disable iff (rst) out_header && m_jet_tdata[`TQJ_OHDR_PROTO_ERR]);
  c_hdr_passed_flags :
  cover property (@(posedge clk) disable iff (rst)
      out_header && (m_jet_tdata[`TQJ_OHDR_VTX_MISS] || m_jet_tdata[`TQJ_OHDR_IN_TRUNC]));
  c_epoch_flip :
  cover property (@(posedge clk) disable iff (rst)
      out_header && epoch_known_reg && m_jet_tdata[`TQJ_OHDR_EPOCH] != epoch_reg);
  c_realign :
  cover property (@(posedge clk) disable iff (rst)
      out_header && frame_seen_reg && m_jet_tdata[`TQJ_OHDR_EVNUM] == '0);

  // ===========================================================================
  // Output words
  // ===========================================================================
  c_twelve_jets :
  cover property (@(posedge clk) disable iff (rst) jet_full);
  c_no_jet :
  cover property (@(posedge clk) disable iff (rst)
      m_jet_tvalid && out_beat_reg == `TQJ_OBEAT_JET0 && m_jet_tdata == 64'd0);
  c_equal_jet_pt :
  cover property (@(posedge clk) disable iff (rst)
      jet_beat && out_beat_reg > `TQJ_OBEAT_JET0 && m_jet_tdata != 64'd0 &&
      m_jet_tdata[`TQJ_OJET_PT] == jet_prev_reg);
  c_jet_pt_full_scale :
  cover property (@(posedge clk) disable iff (rst)
      jet_beat && m_jet_tdata[`TQJ_OJET_PT] == `TQJ_JPT_MAX);
  c_met_zero_sum :
  cover property (@(posedge clk) disable iff (rst)
      mag_beat && m_jet_tdata[`TQJ_OMET_MAG] == '0 && m_jet_tdata[`TQJ_OMET_SUMET] != '0);
  c_met_phi_low :
  cover property (@(posedge clk) disable iff (rst)
      mag_beat && m_jet_tdata[`TQJ_OMET_PHI] == PHI_MIN);
  c_sumet_full_scale :
  cover property (@(posedge clk) disable iff (rst)
      mag_beat && m_jet_tdata[`TQJ_OMET_SUMET] == 16'hFFFF);

  // ===========================================================================
  // Input frames
  // ===========================================================================
  c_header_missing :
  cover property (@(posedge clk) disable iff (rst) in_beat_reg == 6'd48 && !in_header);
  c_headers_differ :
  cover property (@(posedge clk) disable iff (rst)
      in_header && (s_pf1_tvalid && s_pf1_tuser && s_pf1_tdata != s_pf0_tdata ||
                    s_pf2_tvalid && s_pf2_tuser && s_pf2_tdata != s_pf0_tdata));
  c_tlast_out_of_place :
  cover property (@(posedge clk) disable iff (rst) in_frame && in_beat_reg != 6'd46 && any_tlast);
  c_candidate_tvalid_low :
  cover property (@(posedge clk) disable iff (rst) in_candidate && !s_pf0_tvalid);
  c_input_full :
  cover property (@(posedge clk) disable iff (rst)
      in_beat_reg == 6'd46 && s_pf0_tdata != 64'd0 && s_pf1_tdata != 64'd0 &&
      s_pf2_tdata != 64'd0);

  // ===========================================================================
  // Status read back
  // ===========================================================================
  c_count_align_pf0 :
  cover property (@(posedge clk) count_read(`TQJ_CNT_ALIGN0));
  c_count_align_pf1 :
  cover property (@(posedge clk) count_read(`TQJ_CNT_ALIGN0 + 1));
  c_count_align_pf2 :
  cover property (@(posedge clk) count_read(`TQJ_CNT_ALIGN0 + 2));
  c_count_proto_pf0 :
  cover property (@(posedge clk) count_read(`TQJ_CNT_PROTO0));
  c_count_proto_pf1 :
  cover property (@(posedge clk) count_read(`TQJ_CNT_PROTO0 + 1));
  c_count_proto_pf2 :
  cover property (@(posedge clk) count_read(`TQJ_CNT_PROTO0 + 2));
  c_count_jet_trunc :
  cover property (@(posedge clk) count_read(`TQJ_CNT_JET_TRUNC));
  c_count_jet_sat :
  cover property (@(posedge clk) count_read(`TQJ_CNT_JET_SAT));
  c_count_met_sat :
  cover property (@(posedge clk) count_read(`TQJ_CNT_MET_SAT));

  // ===========================================================================
  // Register accesses
  // ===========================================================================
  c_refused_write :
  cover property (@(posedge clk) write_done && pslverr);
  c_refused_read :
  cover property (@(posedge clk) read_done && pslverr);
  c_staging_write :
  cover property (@(posedge clk)
      write_done && !pslverr && offset >= REG_SEED_THR && offset <= REG_ORBIT_LEN);
  c_commit :
  cover property (@(posedge clk)
      write_done && !pslverr && offset == REG_CTRL && pstrb[0] && pwdata[0]);
  c_clear :
  cover property (@(posedge clk)
      write_done && !pslverr && offset == REG_CTRL && pstrb[0] && pwdata[2]);
  c_resync :
  cover property (@(posedge clk)
      write_done && !pslverr && offset == REG_CTRL && pstrb[0] && pwdata[1]);
  c_partial_strobe :
  cover property (@(posedge clk) write_done && pstrb != 4'hF && pstrb != 4'h0);
  c_access_held :
  cover property (@(posedge clk) psel && penable && !presetn);

  // ===========================================================================
  // Resets under traffic
  // ===========================================================================
  c_aresetn_in_traffic :
  cover property (@(posedge clk) !aresetn && presetn && (s_pf0_tvalid || m_jet_tvalid));
  c_presetn_in_traffic :
  cover property (@(posedge clk) aresetn && !presetn && s_pf0_tvalid);
  c_both_in_traffic :
  cover property (@(posedge clk) !aresetn && !presetn && (s_pf0_tvalid || m_jet_tvalid));
  c_apb_after_aresetn :
  cover property (@(posedge clk) aresetn && !aresetn_reg && presetn_reg && setup);
  c_apb_after_presetn :
  cover property (@(posedge clk) presetn && !presetn_reg && aresetn_reg && setup);
  c_header_after_aresetn :
  cover property (@(posedge clk) aresetn && !aresetn_reg && presetn_reg && in_header);
  c_header_after_presetn :
  cover property (@(posedge clk) presetn && !presetn_reg && aresetn_reg && in_header);

endmodule

bind tq_jetmet tq_jetmet_cover u_jetmet_cover (.*);
