// =============================================================================
// tq_outsort_frame_fv.sv : formal harness for the output frame timing
// =============================================================================
`include "tq_defs.vh"

// The ranking core is cut out by the script, so its outputs are free on
// every cycle and the frame shape is proved for any region contents.
module tq_outsort_frame_fv (
    input logic                    clk,
    input logic                    rst_n,
    input logic [   `TQ_CFG_W-1:0] cfg_bank0,
    input logic [   `TQ_CFG_W-1:0] cfg_bank1,
    input logic                    out_start,
    input logic [             2:0] out_region,
    input logic [   `TQ_TAG_W-1:0] out_tag,
    input logic [`TQ_CH_BUS_W-1:0] pp_ch,
    input logic [`TQ_NE_BUS_W-1:0] pp_ne,
    input logic                    out_hdr_valid,
    input logic [            63:0] out_hdr_word
);

  logic [2:0]       tvalid;
  logic [2:0][63:0] tdata;
  logic [2:0]       tlast;
  logic [2:0]       tuser;
  logic             out_stat_valid;
  logic [5:0]       out_stat_trunc;

  tq_outsort dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_bank0     (cfg_bank0),
      .cfg_bank1     (cfg_bank1),
      .out_start     (out_start),
      .out_region    (out_region),
      .out_tag       (out_tag),
      .pp_ch         (pp_ch),
      .pp_ne         (pp_ne),
      .out_hdr_valid (out_hdr_valid),
      .out_hdr_word  (out_hdr_word),
      .m_pf0_tvalid  (tvalid[0]),
      .m_pf0_tdata   (tdata[0]),
      .m_pf0_tlast   (tlast[0]),
      .m_pf0_tuser   (tuser[0]),
      .m_pf1_tvalid  (tvalid[1]),
      .m_pf1_tdata   (tdata[1]),
      .m_pf1_tlast   (tlast[1]),
      .m_pf1_tuser   (tuser[1]),
      .m_pf2_tvalid  (tvalid[2]),
      .m_pf2_tdata   (tdata[2]),
      .m_pf2_tlast   (tlast[2]),
      .m_pf2_tuser   (tuser[2]),
      .out_stat_valid(out_stat_valid),
      .out_stat_trunc(out_stat_trunc)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Output headers come a frame apart while the datapath is out of reset,
  // which the schedule proof on tq_ctrl establishes.
  localparam int LAST_BEAT = `TQ_FRAME - 1;

  logic        past_reg = 1'b0;
  logic        armed_reg = 1'b0;
  logic        frame_reg = 1'b0;
  logic [ 5:0] beat_reg;
  logic        hdr_reg;
  logic [63:0] word_reg;

  always_ff @(posedge clk) begin
    past_reg  <= 1'b1;
    armed_reg <= armed_reg | ~rst_n;
    hdr_reg   <= rst_n & out_hdr_valid;
    word_reg  <= out_hdr_word;
    if (!rst_n) begin
      frame_reg <= 1'b0;
    end else if (out_hdr_valid) begin
      frame_reg <= 1'b1;
      beat_reg  <= 6'd0;
    end else if (frame_reg) begin
      frame_reg <= int'(beat_reg) != LAST_BEAT;
      beat_reg  <= beat_reg + 6'd1;
    end
  end

  always_comb begin
    if (frame_reg && int'(beat_reg) < LAST_BEAT) assume (!out_hdr_valid);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // beat_reg is the beat presented on this cycle
  logic beat_valid;

  assign beat_valid = beat_reg == 6'd0 || (int'(beat_reg) <= `TQ_FRAME - 2 &&
                      (int'(beat_reg) - 1) % `TQ_REGION_CYC < `TQ_NOUT / 3);

  always_comb begin
    // header beat on every stream, one cycle after out_hdr_valid
    if (past_reg) begin
      for (int s = 0; s < 3; s++) begin
        assert (tuser[s] == hdr_reg);
        if (hdr_reg) begin
          assert (tvalid[s]);
          assert (tdata[s] == word_reg);
          assert (!tlast[s]);
        end
      end
    end

    // frame shape, and idle streams outside frames
    if (armed_reg) begin
      for (int s = 0; s < 3; s++) begin
        if (frame_reg) begin
          assert (tvalid[s] == beat_valid);
          assert (tlast[s] == (int'(beat_reg) == `TQ_FRAME - 2));
        end else begin
          assert (!tvalid[s] && !tlast[s]);
        end
      end
    end
  end

  always_comb begin
    cover (frame_reg && int'(beat_reg) == LAST_BEAT);
  end

endmodule
