// =============================================================================
// tq_pv_peak_chk.sv : bound assertions for tq_pv_peak
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pv_peak_chk (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     start,
    input logic [                   `TQV_TAG_W-1:0] start_tag,
    // only PEAK_MIN is compared
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [                   `TQV_CFG_W-1:0] cfg_bank0,
    input logic [                   `TQV_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [              `TQV_PEAK_DEPTH-2:0] stage_valid_reg,
    input logic [                `TQV_TREE_CYC+2:0] stage_epoch_reg,
    input logic [(`TQV_PEAK_DEPTH-1)*`TQV_BX_W-1:0] stage_bx_reg,
    input logic                                     m_vtx_tvalid,
    input logic [                             63:0] m_vtx_tdata,
    input logic                                     m_vtx_tlast,
    input logic                                     stat_no_vtx,
    input logic                                     stat_vtx_sent
);

  localparam int DEPTH = `TQV_PEAK_DEPTH;
  localparam int LAST = DEPTH - 1;
  localparam int BX_W = `TQV_BX_W;
  localparam int HIST = DEPTH + 1;

  // the epoch is carried up to the bin fetch, the last stage that reads a bank
  localparam int EPOCH_STAGES = `TQV_TREE_CYC + 3;

  localparam int Z0_LIMIT = 512 - (1 << (`TQV_BIN_SHIFT - 1));
  localparam logic signed [`TQV_Z0_W-1:0] Z0_HIGH = `TQV_Z0_W'(Z0_LIMIT);
  localparam logic signed [`TQV_Z0_W-1:0] Z0_LOW = `TQV_Z0_W'(-Z0_LIMIT);

  // Simulation starts from random state, so nothing is checked before the
  // first reset, and checks that look one cycle back wait one cycle more.
  logic armed;
  logic settled;
  initial begin
    armed   = 1'b0;
    settled = 1'b0;
  end
  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
    settled <= armed;
  end

  // ===========================================================================
  // Start history
  // ===========================================================================
  // bit k: start k + 1 cycles ago with no reset since
  logic [HIST-1:0] start_hist;

  // entry k: start_tag k cycles ago
  logic [`TQV_TAG_W-1:0] tag_hist[1:HIST];

  always_ff @(posedge clk) begin
    if (!rst_n) start_hist <= '0;
    else start_hist <= {start_hist[HIST-2:0], start};
  end

  always_ff @(posedge clk) begin
    tag_hist[1] <= start_tag;
    for (int age = 2; age <= HIST; age++) tag_hist[age] <= tag_hist[age-1];
  end

  // verilog_format: off
  // ===========================================================================
  // Stages
  // ===========================================================================
  a_stage_valid :
  assert property (@(posedge clk) disable iff (!armed)
      stage_valid_reg == start_hist[LAST-1:0]);

  genvar k;
  generate
    for (k = 1; k <= LAST; k++) begin : g_stage
      a_stage_bx :
      assert property (@(posedge clk) disable iff (!settled)
          stage_valid_reg[k-1]
          |-> stage_bx_reg[(k-1)*BX_W+:BX_W] == tag_hist[k][`TQV_TAG_BX]);

      if (k <= EPOCH_STAGES) begin : g_epoch
        a_stage_epoch :
        assert property (@(posedge clk) disable iff (!settled)
            stage_valid_reg[k-1]
            |-> stage_epoch_reg[k-1] == tag_hist[k][`TQV_TAG_EPOCH]);
      end
    end
  endgenerate

  // ===========================================================================
  // Vertex word
  // ===========================================================================
  a_word_time :
  assert property (@(posedge clk) disable iff (!armed)
      m_vtx_tvalid |-> start_hist[DEPTH-1]);

  a_word_bx :
  assert property (@(posedge clk) disable iff (!settled)
      m_vtx_tvalid |-> m_vtx_tdata[`TQV_VTX_BX] == tag_hist[DEPTH][`TQV_TAG_BX]);

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!armed)
      !m_vtx_tvalid |-> m_vtx_tdata == '0);

  a_tlast :
  assert property (@(posedge clk) disable iff (!armed)
      m_vtx_tlast == m_vtx_tvalid);

  a_pad_zero :
  assert property (@(posedge clk) disable iff (!armed)
      m_vtx_tdata[63:`TQV_VTX_USED_W] == '0);

  a_z0_range :
  assert property (@(posedge clk) disable iff (!armed)
      m_vtx_tvalid
      |-> $signed(m_vtx_tdata[`TQV_VTX_Z0]) >= Z0_LOW
      && $signed(m_vtx_tdata[`TQV_VTX_Z0]) <= Z0_HIGH);

  a_sum_floor :
  assert property (@(posedge clk) disable iff (!settled)
      m_vtx_tvalid
      |-> m_vtx_tdata[`TQV_VTX_SUM] != '0
      && m_vtx_tdata[`TQV_VTX_SUM] >= (tag_hist[DEPTH][`TQV_TAG_EPOCH] ?
          cfg_bank1[`TQV_CFG_PEAK_MIN] : cfg_bank0[`TQV_CFG_PEAK_MIN]));

  // ===========================================================================
  // Status pulses
  // ===========================================================================
  a_stat_sent :
  assert property (@(posedge clk) disable iff (!settled)
      stat_vtx_sent == ($past(rst_n) && $past(m_vtx_tvalid)));

  a_stat_event :
  assert property (@(posedge clk) disable iff (!settled)
      (stat_vtx_sent || stat_no_vtx) == ($past(rst_n) && $past(start_hist[DEPTH-1])));

  a_stat_one :
  assert property (@(posedge clk) disable iff (!armed)
      !(stat_vtx_sent && stat_no_vtx));
  // verilog_format: on

endmodule

bind tq_pv_peak tq_pv_peak_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (start),
    .start_tag      (start_tag),
    .cfg_bank0      (cfg_bank0),
    .cfg_bank1      (cfg_bank1),
    .stage_valid_reg(stage_valid_reg),
    .stage_epoch_reg(stage_epoch_reg),
    .stage_bx_reg   (stage_bx_reg),
    .m_vtx_tvalid   (m_vtx_tvalid),
    .m_vtx_tdata    (m_vtx_tdata),
    .m_vtx_tlast    (m_vtx_tlast),
    .stat_no_vtx    (stat_no_vtx),
    .stat_vtx_sent  (stat_vtx_sent)
);
