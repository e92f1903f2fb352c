// =============================================================================
// tq_pv_ingress_chk.sv : bound assertions for tq_pv_ingress
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pv_ingress_chk (
    input logic                              clk,
    input logic                              rst_n,
    input logic [            `TQV_NLINK-1:0] s_trk_tvalid,
    input logic [         `TQV_NLINK*64-1:0] s_trk_tdata,
    input logic [            `TQV_NLINK-1:0] s_trk_tuser,
    input logic                              frame_on,
    input logic [                       5:0] frame_cycle,
    input logic                              frame_epoch,
    input logic [             `TQV_BX_W-1:0] exp_bx,
    input logic                              exp_orbit,
    input logic [            `TQV_CFG_W-1:0] cfg_bank0,
    input logic [            `TQV_CFG_W-1:0] cfg_bank1,
    input logic [            `TQV_NLINK-1:0] hdr_valid,
    input logic [            `TQV_NLINK-1:0] hdr_orbit,
    input logic [  `TQV_NLINK*`TQV_BX_W-1:0] hdr_bx,
    input logic [`TQV_NLINK*`TQV_LANE_W-1:0] lanes,
    input logic [            `TQV_NLINK-1:0] stat_align_err,
    input logic [            `TQV_NLINK-1:0] stat_proto_err,
    input logic [        `TQV_SEL_CNT_W-1:0] stat_sel_count,
    input logic [            `TQV_NLINK-1:0] sel_valid,
    input logic [  `TQV_NLINK*`TQV_WT_W-1:0] sel_weight,
    input logic [ `TQV_NLINK*`TQV_BIN_W-1:0] sel_bin
);

  // verilog_format: off
  localparam int NLINK  = `TQV_NLINK;
  localparam int WT_W   = `TQV_WT_W;
  localparam int BIN_W  = `TQV_BIN_W;
  localparam int LANE_W = `TQV_LANE_W;
  localparam int LAST   = `TQV_FRAME - 1;

  typedef logic [LANE_W-1:0] lane_t;

  function automatic lane_t lane_of(logic valid, logic [BIN_W-1:0] bin, logic [WT_W-1:0] weight);
    lane_of = '0;
    if (valid) begin
      lane_of[`TQV_LANE_VALID] = 1'b1;
      lane_of[`TQV_LANE_BIN]   = bin;
      lane_of[`TQV_LANE_WT]    = weight;
    end
  endfunction

  function automatic logic [BIN_W-1:0] bin_of(lane_t lane);
    return lane[`TQV_LANE_BIN];
  endfunction

  // Flops start random in simulation, so nothing is checked until two
  // cycles of history have been written after the first reset.  The history
  // is kept in plain registers because $past under disable iff is not
  // updated while the property is disabled.
  logic [2:0] armed_reg;
  initial armed_reg = '0;
  always @(posedge clk) begin
    if (!rst_n) armed_reg <= 3'b001;
    else if (armed_reg != 0) armed_reg <= {armed_reg[1:0], 1'b1};
  end
  wire armed = armed_reg[2];

  // ===========================================================================
  // Cuts of the frame's epoch
  // ===========================================================================
  logic [ `TQV_PT_W-1:0] pt_min;
  logic [ `TQV_PT_W-1:0] pt_max;
  logic [`TQV_ETA_W-1:0] eta_max;

  assign pt_min  = frame_epoch ? cfg_bank1[`TQV_CFG_PT_MIN]  : cfg_bank0[`TQV_CFG_PT_MIN];
  assign pt_max  = frame_epoch ? cfg_bank1[`TQV_CFG_PT_MAX]  : cfg_bank0[`TQV_CFG_PT_MAX];
  assign eta_max = frame_epoch ? cfg_bank1[`TQV_CFG_ETA_MAX] : cfg_bank0[`TQV_CFG_ETA_MAX];

  // ===========================================================================
  // Per link, from the port values
  // ===========================================================================
  for (genvar s = 0; s < NLINK; s++) begin : g_link
    logic        valid1_reg;
    logic        user1_reg;
    logic [63:0] data1_reg;
    logic        start;
    logic        body;
    logic        header;
    logic        mismatch;
    logic        pass;
    logic signed [`TQV_ETA_W:0] eta;
    logic [`TQV_ETA_W:0] eta_abs;
    logic [`TQV_Z0_W-1:0] z0;
    logic [WT_W-1:0]      weight;
    logic [BIN_W-1:0]     bin;

    logic        start2_reg;
    logic        header2_reg;
    logic        mismatch2_reg;
    logic        quiet2_reg;
    logic        candidate2_reg;
    logic [WT_W-1:0]  weight2_reg;
    logic [BIN_W-1:0] bin2_reg;

    always_ff @(posedge clk) begin
      valid1_reg <= rst_n && s_trk_tvalid[s];
      user1_reg  <= s_trk_tuser[s];
      data1_reg  <= s_trk_tdata[s*64+:64];
    end

    assign start    = frame_on && frame_cycle == 6'd0;
    assign body     = frame_on && frame_cycle != 6'd0 && int'(frame_cycle) <= LAST;
    assign header   = valid1_reg && user1_reg;
    assign mismatch = data1_reg[`TQV_IHDR_BX] != exp_bx || data1_reg[`TQV_IHDR_ORBIT] != exp_orbit;

    // selection rule, written from the cut definitions
    assign eta     = (`TQV_ETA_W + 1)'($signed(data1_reg[`TQV_TRK_ETA]));
    assign eta_abs = eta < 0 ? -eta : eta;
    assign pass    = data1_reg[`TQV_TRK_PT] >= pt_min && eta_abs <= {1'b0, eta_max};
    assign weight  = WT_W'(data1_reg[`TQV_TRK_PT] < pt_max ? data1_reg[`TQV_TRK_PT] : pt_max);
    assign z0      = data1_reg[`TQV_TRK_Z0];
    assign bin     = BIN_W'((int'($signed(z0)) + 512) >> `TQV_BIN_SHIFT);

    always_ff @(posedge clk) begin
      start2_reg     <= rst_n && start;
      header2_reg    <= header;
      mismatch2_reg  <= mismatch;
      quiet2_reg     <= !rst_n || !frame_on;
      candidate2_reg <= rst_n && body && valid1_reg && !user1_reg && pass;
      weight2_reg    <= weight;
      bin2_reg       <= bin;
    end

    a_hdr_valid :
    assert property (@(posedge clk) disable iff (!armed)
        hdr_valid[s] == header);

    a_hdr_fields :
    assert property (@(posedge clk) disable iff (!armed)
        hdr_valid[s] |-> hdr_bx[s*`TQV_BX_W+:`TQV_BX_W] == data1_reg[`TQV_IHDR_BX]
                         && hdr_orbit[s] == data1_reg[`TQV_IHDR_ORBIT]);

    // the header check is decided by the cycle-0 beat alone
    a_align_err :
    assert property (@(posedge clk) disable iff (!armed)
        stat_align_err[s] == (start2_reg && header2_reg && mismatch2_reg));

    a_proto_no_header :
    assert property (@(posedge clk) disable iff (!armed)
        start2_reg && !header2_reg |-> stat_proto_err[s]);

    a_proto_with_header :
    assert property (@(posedge clk) disable iff (!armed)
        start2_reg && header2_reg |-> !stat_proto_err[s]);

    a_quiet_off_frame :
    assert property (@(posedge clk) disable iff (!armed)
        quiet2_reg |-> !stat_align_err[s] && !stat_proto_err[s] && !sel_valid[s]);

    a_select_only_candidates :
    assert property (@(posedge clk) disable iff (!armed)
        sel_valid[s] |-> candidate2_reg);

    a_select_fields :
    assert property (@(posedge clk) disable iff (!armed)
        sel_valid[s] |-> sel_weight[s*WT_W+:WT_W] == weight2_reg
                         && sel_bin[s*BIN_W+:BIN_W] == bin2_reg);
  end

  // ===========================================================================
  // Merge, from the selected tracks of the cycle before
  // ===========================================================================
  logic [NLINK-1:0]       valid3_reg;
  logic [NLINK*WT_W-1:0]  weight3_reg;
  logic [NLINK*BIN_W-1:0] bin3_reg;
  logic [NLINK*LANE_W-1:0] expect_lanes;
  logic [WT_W+1:0]        lane_sum;
  logic [WT_W+1:0]        sel_sum3;

  always_ff @(posedge clk) begin
    valid3_reg  <= rst_n ? sel_valid : '0;
    weight3_reg <= sel_weight;
    bin3_reg    <= sel_bin;
  end

  // every selected weight goes to the lowest link of its bin
  always_comb begin
    logic [NLINK-1:0][WT_W-1:0] sums;
    logic [NLINK-1:0]           owner;
    sums  = '0;
    owner = '0;
    for (int i = 0; i < NLINK; i++) begin
      int first;
      first = i;
      for (int j = NLINK - 1; j >= 0; j--)
        if (j < i && valid3_reg[j] && bin3_reg[j*BIN_W+:BIN_W] == bin3_reg[i*BIN_W+:BIN_W])
          first = j;
      if (valid3_reg[i]) begin
        owner[first] = 1'b1;
        sums[first]  = sums[first] + weight3_reg[i*WT_W+:WT_W];
      end
    end
    for (int i = 0; i < NLINK; i++)
      expect_lanes[i*LANE_W+:LANE_W] = lane_of(owner[i], bin3_reg[i*BIN_W+:BIN_W], sums[i]);
  end

  always_comb begin
    lane_sum = '0;
    sel_sum3 = '0;
    for (int i = 0; i < NLINK; i++) begin
      if (lanes[i*LANE_W+`TQV_LANE_VALID]) lane_sum = lane_sum + (WT_W+2)'(lanes[i*LANE_W+:WT_W]);
      if (valid3_reg[i]) sel_sum3 = sel_sum3 + (WT_W+2)'(weight3_reg[i*WT_W+:WT_W]);
    end
  end

  a_lanes_merge :
  assert property (@(posedge clk) disable iff (!armed)
      lanes == expect_lanes);

  a_lanes_keep_sum :
  assert property (@(posedge clk) disable iff (!armed)
      lane_sum == sel_sum3);

  a_sel_count :
  assert property (@(posedge clk) disable iff (!armed)
      int'(stat_sel_count) == $countones(valid3_reg));

  for (genvar i = 0; i < NLINK; i++) begin : g_lane
    a_lane_null :
    assert property (@(posedge clk) disable iff (!armed)
        !lanes[i*LANE_W+`TQV_LANE_VALID] |-> lanes[i*LANE_W+:LANE_W] == '0);

    for (genvar j = i + 1; j < NLINK; j++) begin : g_pair
      a_lane_bins_differ :
      assert property (@(posedge clk) disable iff (!armed)
          lanes[i*LANE_W+`TQV_LANE_VALID] && lanes[j*LANE_W+`TQV_LANE_VALID]
          |-> bin_of(lanes[i*LANE_W+:LANE_W]) != bin_of(lanes[j*LANE_W+:LANE_W]));
    end
  end

  // reachability of the merge cases
  c_merge_three :
  cover property (@(posedge clk) disable iff (!armed)
      valid3_reg == 3'b111 && $countones({lanes[2*LANE_W+`TQV_LANE_VALID],
                                           lanes[LANE_W+`TQV_LANE_VALID],
                                           lanes[`TQV_LANE_VALID]}) == 1);

  c_merge_upper_pair :
  cover property (@(posedge clk) disable iff (!armed)
      valid3_reg == 3'b111 && lanes[`TQV_LANE_VALID] && lanes[LANE_W+`TQV_LANE_VALID]
      && !lanes[2*LANE_W+`TQV_LANE_VALID]);
  // verilog_format: on

endmodule

bind tq_pv_ingress tq_pv_ingress_chk u_chk (.*);
