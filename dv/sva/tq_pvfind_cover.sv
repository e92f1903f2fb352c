// =============================================================================
// tq_pvfind_cover.sv : tq_pvfind cover points of the test plan
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pvfind_cover (
    input logic clk,
    input logic aresetn,
    input logic presetn,

    input logic s_trk0_tvalid,
    input logic s_trk0_tuser,

    input logic        m_vtx_tvalid,
    // only the fields and bits that the cover points name are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [63:0] m_vtx_tdata,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,

    // hand-off nets of the top level
    input logic                      dp_rst_n,
    input logic                      frame_on,
    input logic [               5:0] frame_cycle,
    input logic                      frame_epoch,
    input logic [     `TQV_BX_W-1:0] exp_bx,
    input logic                      exp_orbit,
    input logic [    `TQV_NLINK-1:0] hdr_valid,
    input logic [    `TQV_NLINK-1:0] hdr_orbit,
    input logic                      peak_start,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [    `TQV_TAG_W-1:0] peak_tag,
    input logic [    `TQV_CFG_W-1:0] cfg_bank0,
    input logic [    `TQV_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [    `TQV_NLINK-1:0] stat_align_err,
    input logic [    `TQV_NLINK-1:0] stat_proto_err,
    input logic [`TQV_SEL_CNT_W-1:0] stat_sel_count,
    input logic                      stat_no_vtx,
    input logic                      stat_vtx_sent
);

  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_REF_PORT = 12'h00C;
  localparam logic [11:0] REG_ERR = 12'h01C;
  localparam logic [11:0] REG_VERSION = 12'h020;
  localparam logic [11:0] REG_PT_MIN = 12'h100;
  localparam logic [11:0] REG_PT_MAX = 12'h104;
  localparam logic [11:0] REG_ETA_MAX = 12'h108;
  localparam logic [11:0] REG_WINDOW = 12'h10C;
  localparam logic [11:0] REG_PEAK_MIN = 12'h110;
  localparam logic [11:0] REG_ORBIT_LEN = 12'h114;
  localparam logic [11:0] REG_COUNT = 12'h200;
  localparam logic [11:0] REG_COUNT_LAST = REG_COUNT + 12'(4 * (`TQV_NCOUNT - 1));
  localparam int D_WORD = `TQV_LATENCY - `TQV_T_ING_HDR;

  // ===========================================================================
  // History
  // ===========================================================================
  // Cover state starts known without a reset, because the resets themselves
  // are among the events covered.
  logic                 aresetn_reg;
  logic                 presetn_reg;
  logic                 frame_on_reg;
  logic [          5:0] frame_cycle_reg;
  logic                 epoch_reg;
  logic [`TQV_BX_W-1:0] bx_reg;
  logic [   D_WORD-1:0] due_reg;
  logic [          1:0] ref_port_reg;

  initial begin
    aresetn_reg     = 1'b1;
    presetn_reg     = 1'b1;
    frame_on_reg    = 1'b0;
    frame_cycle_reg = 6'd0;
    epoch_reg       = 1'b0;
    bx_reg          = '0;
    due_reg         = '0;
    ref_port_reg    = 2'd0;
  end

  wire hdr = frame_on && frame_cycle == 6'd0;
  wire aligning = hdr && !frame_on_reg;

  // APB
  wire [11:0] offset = {paddr[11:2], 2'b00};
  wire apb_done = psel && penable && pready;
  wire write_done = apb_done && pwrite;
  wire setup = psel && !penable;
  wire refused = write_done && pslverr;
  wire ctrl_write = write_done && !pslverr && offset == REG_CTRL && pstrb[0];
  wire mapped = offset <= REG_VERSION || (offset >= REG_PT_MIN && offset <= REG_ORBIT_LEN) ||
      (offset >= REG_COUNT && offset <= REG_COUNT_LAST);

  always @(posedge clk) begin
    aresetn_reg     <= aresetn;
    presetn_reg     <= presetn;
    frame_on_reg    <= frame_on;
    frame_cycle_reg <= frame_cycle;
    due_reg         <= !dp_rst_n ? '0 : {due_reg[D_WORD-2:0], hdr};
    if (hdr) begin
      epoch_reg <= frame_epoch;
      bx_reg    <= exp_bx;
    end
    // REF_PORT as the bus has written it
    if (!presetn) begin
      ref_port_reg <= 2'd0;
    end else if (write_done && !pslverr && offset == REG_REF_PORT && pstrb[0]) begin
      ref_port_reg <= pwdata[1:0];
    end
  end

  // window width of the event starting its peak search
  wire [`TQV_WIN_W-1:0] start_win = peak_tag[`TQV_TAG_EPOCH] ? cfg_bank1[`TQV_CFG_WIN] :
                                                              cfg_bank0[`TQV_CFG_WIN];

  // ===========================================================================
  // Alignment and counters
  // ===========================================================================
  c_align_port0 :
  cover property (@(posedge clk) aligning && ref_port_reg == 2'd0);
  c_align_port1 :
  cover property (@(posedge clk) aligning && ref_port_reg == 2'd1);
  c_align_port2 :
  cover property (@(posedge clk) aligning && ref_port_reg == 2'd2);
  c_align_snapshot :
  cover property (@(posedge clk) aligning && frame_epoch != epoch_reg);
  c_orbit_header_ignored :
  cover property (@(posedge clk) frame_on && frame_cycle != 6'd0 && |(hdr_valid & hdr_orbit));
  c_bx_wrap :
  cover property (@(posedge clk) hdr && !aligning && !exp_orbit && exp_bx < bx_reg);
  c_commit_in_flight :
  cover property (@(posedge clk) hdr && !aligning && frame_epoch != epoch_reg);

  // ===========================================================================
  // Status counters
  // ===========================================================================
  c_count_align_trk0 :
  cover property (@(posedge clk) presetn && stat_align_err[0]);
  c_count_align_trk1 :
  cover property (@(posedge clk) presetn && stat_align_err[1]);
  c_count_align_trk2 :
  cover property (@(posedge clk) presetn && stat_align_err[2]);
  c_count_proto_trk0 :
  cover property (@(posedge clk) presetn && stat_proto_err[0]);
  c_count_proto_trk1 :
  cover property (@(posedge clk) presetn && stat_proto_err[1]);
  c_count_proto_trk2 :
  cover property (@(posedge clk) presetn && stat_proto_err[2]);
  c_count_no_vtx :
  cover property (@(posedge clk) presetn && stat_no_vtx);
  c_count_vtx_sent :
  cover property (@(posedge clk) presetn && stat_vtx_sent);
  c_count_trk_sel :
  cover property (@(posedge clk) presetn && stat_sel_count != '0);
  c_count_trk_sel_three :
  cover property (@(posedge clk) presetn && stat_sel_count == 2'd3);

  // ===========================================================================
  // Words and windows
  // ===========================================================================
  c_window_one :
  cover property (@(posedge clk) peak_start && start_win == 3'd1);
  c_window_four :
  cover property (@(posedge clk) peak_start && start_win == 3'd4);
  c_sum_saturated :
  cover property (@(posedge clk) m_vtx_tvalid && m_vtx_tdata[`TQV_VTX_SUM] == 16'hFFFF);
  c_event_no_word :
  cover property (@(posedge clk) dp_rst_n && due_reg[D_WORD-1] && !m_vtx_tvalid);

  // ===========================================================================
  // Register accesses
  // ===========================================================================
  c_refused_unmapped :
  cover property (@(posedge clk) refused && !mapped);
  c_refused_read_only :
  cover property (@(posedge clk) refused && mapped && (offset < REG_CTRL ||
      (offset > REG_REF_PORT && offset < REG_ERR) || offset == REG_VERSION));
  c_refused_staging :
  cover property (@(posedge clk)
      refused && (offset == REG_PT_MIN || offset == REG_PT_MAX || offset == REG_ETA_MAX ||
                  offset == REG_PEAK_MIN));
  c_refused_window :
  cover property (@(posedge clk)
      refused && offset == REG_WINDOW && pstrb[0] && (pwdata[2:0] == 3'd0 || pwdata[2:0] > 3'd4));
  c_refused_orbit_len :
  cover property (@(posedge clk)
      refused && offset == REG_ORBIT_LEN && pstrb[1:0] == 2'b11 && pwdata[9:0] < 10'd4);
  c_refused_ref_port :
  cover property (@(posedge clk)
      refused && offset == REG_REF_PORT && pstrb[0] && pwdata[1:0] == 2'd3);
  c_commit :
  cover property (@(posedge clk) ctrl_write && pwdata[0]);
  c_clear :
  cover property (@(posedge clk) ctrl_write && pwdata[2]);
  c_resync :
  cover property (@(posedge clk) ctrl_write && pwdata[1]);
  c_partial_strobe :
  cover property (@(posedge clk) write_done && pstrb != 4'hF && pstrb != 4'h0);
  c_access_held :
  cover property (@(posedge clk) psel && penable && !presetn);

  // ===========================================================================
  // Resets
  // ===========================================================================
  c_aresetn_mid_event :
  cover property (@(posedge clk)
      !aresetn && aresetn_reg && presetn && frame_on_reg && frame_cycle_reg != 6'(`TQV_FRAME - 1));
  c_presetn_mid_event :
  cover property (@(posedge clk) aresetn && !presetn && presetn_reg && frame_on && !hdr);
  c_both_mid_event :
  cover property (@(posedge clk) !aresetn && !presetn && aresetn_reg && frame_on_reg);
  c_aresetn_on_word :
  cover property (@(posedge clk) !aresetn && aresetn_reg && m_vtx_tvalid);
  c_aresetn_before_word :
  cover property (@(posedge clk) !aresetn_reg && $past(aresetn_reg) && $past(due_reg[D_WORD-2]));
  c_apb_after_aresetn :
  cover property (@(posedge clk) aresetn && !aresetn_reg && presetn_reg && setup);
  c_apb_after_presetn :
  cover property (@(posedge clk) presetn && !presetn_reg && aresetn_reg && setup);
  c_header_after_aresetn :
  cover property (@(posedge clk)
      aresetn && !aresetn_reg && presetn_reg && s_trk0_tvalid && s_trk0_tuser);
  c_err_clear :
  cover property (@(posedge clk) write_done && !pslverr && offset == REG_ERR);

endmodule

bind tq_pvfind tq_pvfind_cover u_pvfind_cover (
    .clk           (clk),
    .aresetn       (aresetn),
    .presetn       (presetn),
    .s_trk0_tvalid (s_trk0_tvalid),
    .s_trk0_tuser  (s_trk0_tuser),
    .m_vtx_tvalid  (m_vtx_tvalid),
    .m_vtx_tdata   (m_vtx_tdata),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .pready        (pready),
    .pslverr       (pslverr),
    .dp_rst_n      (dp_rst_n),
    .frame_on      (frame_on),
    .frame_cycle   (frame_cycle),
    .frame_epoch   (frame_epoch),
    .exp_bx        (exp_bx),
    .exp_orbit     (exp_orbit),
    .hdr_valid     (hdr_valid),
    .hdr_orbit     (hdr_orbit),
    .peak_start    (peak_start),
    .peak_tag      (peak_tag),
    .cfg_bank0     (cfg_bank0),
    .cfg_bank1     (cfg_bank1),
    .stat_align_err(stat_align_err),
    .stat_proto_err(stat_proto_err),
    .stat_sel_count(stat_sel_count),
    .stat_no_vtx   (stat_no_vtx),
    .stat_vtx_sent (stat_vtx_sent)
);
