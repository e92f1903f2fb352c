// =============================================================================
// tq_pfc_cover.sv : top-level cover points of the test plan
// =============================================================================
`include "tq_defs.vh"

module tq_pfc_cover (
    input wire clk,
    input wire aresetn,
    input wire dp_rst_n,

    input wire        s_vtx_tvalid,
    input wire [63:0] s_vtx_tdata,

    input wire        m_pf0_tvalid,
    input wire [63:0] m_pf0_tdata,
    input wire        m_pf0_tlast,
    input wire        m_pf0_tuser,
    input wire        m_pf1_tvalid,
    input wire [63:0] m_pf1_tdata,
    input wire        m_pf1_tuser,
    input wire        m_pf2_tvalid,
    input wire [63:0] m_pf2_tdata,
    input wire        m_pf2_tuser,

    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [11:0] paddr,
    input wire        pready,

    input wire                 ing_run,
    input wire                 ing_hdr,
    input wire [`TQ_TAG_W-1:0] ing_tag,
    input wire                 vtx_open,
    input wire [ `TQ_BX_W-1:0] vtx_open_bx,

    input wire                  ing_evt_valid,
    input wire [`TQ_DROP_W-1:0] ing_evt_drop_trk,
    input wire [`TQ_DROP_W-1:0] ing_evt_drop_had,
    input wire [`TQ_DROP_W-1:0] ing_evt_drop_em,
    input wire [`TQ_DROP_W-1:0] ing_evt_drop_mu,
    input wire [ `TQ_NPORT-1:0] ing_stat_align_err,
    input wire [ `TQ_NPORT-1:0] ing_stat_proto_err,
    input wire [ `TQ_OOS_W-1:0] ing_stat_oos,

    input wire vtx_frz_valid,
    input wire vtx_frz_missing,
    input wire vtx_stat_late,
    input wire vtx_stat_unmatched,
    input wire vtx_stat_dup,

    input wire                   out_stat_valid,
    input wire [`TQ_TRUNC_W-1:0] out_stat_trunc
);

  wire rst = !aresetn || !dp_rst_n;

  // ===========================================================================
  // Frame position and content
  // ===========================================================================
  wire       out_header = m_pf0_tvalid && m_pf0_tuser;
  wire       stream_word0 = m_pf0_tvalid && !m_pf0_tuser && m_pf0_tdata != 64'd0;
  wire       stream_word1 = m_pf1_tvalid && !m_pf1_tuser && m_pf1_tdata != 64'd0;
  wire       stream_word2 = m_pf2_tvalid && !m_pf2_tuser && m_pf2_tdata != 64'd0;
  wire       any_word = stream_word0 || stream_word1 || stream_word2;

  reg        frame_reg;
  reg  [5:0] beat_reg;
  reg        filled_reg;

  always @(posedge clk) begin
    if (rst) begin
      frame_reg  <= 1'b0;
      beat_reg   <= 6'd0;
      filled_reg <= 1'b0;
    end else if (out_header) begin
      frame_reg  <= 1'b1;
      beat_reg   <= 6'd1;
      filled_reg <= 1'b0;
    end else begin
      if (beat_reg != 6'd63) beat_reg <= beat_reg + 6'd1;
      if (any_word) filled_reg <= 1'b1;
    end
  end

  function automatic has_id(input valid, input user, input [63:0] data, input [2:0] id);
    has_id = valid && !user && data[`TQ_OUT_ID] == id;
  endfunction

  function automatic any_id(input [2:0] id);
    any_id = has_id(m_pf0_tvalid, m_pf0_tuser, m_pf0_tdata, id) ||
        has_id(m_pf1_tvalid, m_pf1_tuser, m_pf1_tdata, id) ||
        has_id(m_pf2_tvalid, m_pf2_tuser, m_pf2_tdata, id);
  endfunction

  // ===========================================================================
  // Event and vertex history
  // ===========================================================================
  // Checker state starts known without a reset, because the reset itself is
  // one of the events being covered.
  reg       epoch_seen_reg;
  reg       epoch_reg;
  reg       realign_reg;
  reg       run_reg;
  reg [7:0] up_cycles_reg;

  initial begin
    epoch_seen_reg = 1'b0;
    epoch_reg      = 1'b0;
    realign_reg    = 1'b0;
    run_reg        = 1'b0;
    up_cycles_reg  = 8'd0;
  end

  always @(posedge clk) begin
    run_reg <= ing_run;
    if (rst) begin
      epoch_seen_reg <= 1'b0;
      up_cycles_reg  <= 8'd0;
      if (run_reg) realign_reg <= 1'b1;
    end else begin
      if (up_cycles_reg != 8'd255) up_cycles_reg <= up_cycles_reg + 8'd1;
      if (ing_hdr) begin
        epoch_seen_reg <= 1'b1;
        epoch_reg      <= ing_tag[`TQ_TAG_EPOCH];
        realign_reg    <= 1'b0;
      end
    end
  end

  // Vertex words are seen at the port, so cycle 72 of an event is 71 cycles
  // after its registered header strobe.
  localparam VTX_DELAY = `TQ_T_VTX_LAST - `TQ_T_ING_HDR;

  reg [VTX_DELAY-1:0] open_line_reg;
  reg [ `TQ_BX_W-1:0] open_bx_reg   [VTX_DELAY];

  integer i;
  always @(posedge clk) begin
    open_line_reg  <= {open_line_reg[VTX_DELAY-2:0], vtx_open && !rst};
    open_bx_reg[0] <= vtx_open_bx;
    for (i = 1; i < VTX_DELAY; i = i + 1) open_bx_reg[i] <= open_bx_reg[i-1];
  end

  wire vtx_on_last = s_vtx_tvalid && up_cycles_reg >= VTX_DELAY &&
      open_line_reg[VTX_DELAY-1] && s_vtx_tdata[`TQ_VTX_BX] == open_bx_reg[VTX_DELAY-1];

  wire apb_write = psel && penable && pwrite && pready;
  wire lut_addr = paddr >= 12'h140 && paddr <= 12'h1C0;

  // ===========================================================================
  // Input lists and links
  // ===========================================================================
  c_drop_trk :
  cover property (@(posedge clk) disable iff (rst) ing_evt_valid && ing_evt_drop_trk != 0);
  c_drop_had :
  cover property (@(posedge clk) disable iff (rst) ing_evt_valid && ing_evt_drop_had != 0);
  c_drop_em :
  cover property (@(posedge clk) disable iff (rst) ing_evt_valid && ing_evt_drop_em != 0);
  c_drop_mu :
  cover property (@(posedge clk) disable iff (rst) ing_evt_valid && ing_evt_drop_mu != 0);
  c_hdr_in_trunc :
  cover property (@(posedge clk) disable iff (rst) out_header && m_pf0_tdata[`TQ_OHDR_IN_TRUNC]);
  c_out_of_sector :
  cover property (@(posedge clk) disable iff (rst) ing_stat_oos != 0);
  c_proto_err :
  cover property (@(posedge clk) disable iff (rst) ing_stat_proto_err != 0);
  c_align_err :
  cover property (@(posedge clk) disable iff (rst) ing_stat_align_err != 0);

  // ===========================================================================
  // Vertex arrival
  // ===========================================================================
  c_vtx_cycle_72 :
  cover property (@(posedge clk) disable iff (rst) vtx_on_last);
  c_vtx_missing :
  cover property (@(posedge clk) disable iff (rst) vtx_frz_valid && vtx_frz_missing);
  c_vtx_late :
  cover property (@(posedge clk) disable iff (rst) vtx_stat_late);
  c_vtx_unmatched :
  cover property (@(posedge clk) disable iff (rst) vtx_stat_unmatched);
  c_vtx_dup :
  cover property (@(posedge clk) disable iff (rst) vtx_stat_dup);

  // ===========================================================================
  // Output frame
  // ===========================================================================
  c_out_trunc :
  cover property (@(posedge clk) disable iff (rst) out_stat_valid && out_stat_trunc != 0);
  c_region_full :
  cover property (@(posedge clk) disable iff (rst)
      frame_reg && beat_reg[2:0] == 3'd6 && stream_word2);
  c_frame_empty :
  cover property (@(posedge clk) disable iff (rst)
      frame_reg && m_pf0_tlast && !filled_reg && !any_word);
  c_id_ch_had :
  cover property (@(posedge clk) disable iff (rst) any_id(`TQ_ID_CH_HAD));
  c_id_electron :
  cover property (@(posedge clk) disable iff (rst) any_id(`TQ_ID_ELECTRON));
  c_id_muon :
  cover property (@(posedge clk) disable iff (rst) any_id(`TQ_ID_MUON));
  c_id_ne_had :
  cover property (@(posedge clk) disable iff (rst) any_id(`TQ_ID_NE_HAD));
  c_id_photon :
  cover property (@(posedge clk) disable iff (rst) any_id(`TQ_ID_PHOTON));

  // ===========================================================================
  // Configuration and resets
  // ===========================================================================
  c_epoch_flip :
  cover property (@(posedge clk) disable iff (rst)
      ing_hdr && epoch_seen_reg && ing_tag[`TQ_TAG_EPOCH] != epoch_reg);
  c_lut_write_running :
  cover property (@(posedge clk) disable iff (rst) apb_write && lut_addr && ing_run);
  c_aresetn_in_frame :
  cover property (@(posedge clk) !aresetn && $past(m_pf0_tvalid));
  c_resync :
  cover property (@(posedge clk) aresetn && !dp_rst_n);
  c_realign :
  cover property (@(posedge clk) disable iff (rst) ing_hdr && realign_reg);

endmodule

bind tq_pfc tq_pfc_cover u_pfc_cover (.*);
