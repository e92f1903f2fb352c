// =============================================================================
// tq_jm_ingress.v : candidate streams, frame checks and fill bank
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_ingress (
    input wire clk,
    input wire rst_n,

    // candidate streams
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

    // frame position and configuration; only ETA_MAX is read here
    input wire                  ing_active,
    input wire [           5:0] ing_beat,
    input wire                  epoch,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`TQJ_CFG_W-1:0] cfg_bank0,
    input wire [`TQJ_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */

    // headers and errors to tq_jm_ctrl
    output wire [  2:0] ing_hdr_seen,
    output wire [191:0] ing_hdr_word,
    output wire [  2:0] ing_proto_err,

    // candidates to the cone engines and tq_jm_met
    output wire [`TQJ_NCAND*`TQJ_CAND_W-1:0] fill_bank,
    output wire                              met_lane_valid,
    output wire [         3*`TQJ_LANE_W-1:0] met_lanes
);

  localparam NSTREAM = `TQJ_NSTREAM;
  localparam NREG = `TQJ_NREG;
  localparam NRANK = `TQJ_NRANK;
  localparam CAND_W = `TQJ_CAND_W;
  localparam LANE_W = `TQJ_LANE_W;
  localparam BEAT_W = 6;
  localparam POS_W = 3;
  localparam REGION_W = BEAT_W - POS_W;

  // candidate beats per region that carry a used rank
  localparam NPOS = (NRANK + NSTREAM - 1) / NSTREAM;
  localparam NGROUP = NREG * NPOS;

  localparam [BEAT_W-1:0] BEAT_LAST = `TQJ_BEAT_LAST;
  localparam integer CAND_POS = `TQJ_NRANK_FRAME / NSTREAM;
  localparam [POS_W-1:0] POS_CAND = CAND_POS[POS_W-1:0];

  // ===========================================================================
  // Beat decode
  // ===========================================================================
  // Beat 8r + 1 + j carries position j of region r.  Beats past the last
  // candidate beat decode as idle.
  wire [  BEAT_W-1:0] beat_index;
  wire [   POS_W-1:0] beat_pos;
  wire [REGION_W-1:0] beat_region;
  wire                beat_hdr;
  wire                beat_cand;
  wire                check_hdr;
  wire                check_cand;
  wire                check_idle;
  wire                last_beat;

  assign beat_index  = ing_beat - 1'b1;
  assign beat_pos    = beat_index[POS_W-1:0];
  assign beat_region = beat_index[BEAT_W-1:POS_W];

  assign beat_hdr    = (ing_beat == {BEAT_W{1'b0}});
  assign beat_cand   = ~beat_hdr & (ing_beat <= BEAT_LAST) & (beat_pos < POS_CAND);
  assign last_beat   = (ing_beat == BEAT_LAST);

  assign check_hdr   = ing_active & beat_hdr;
  assign check_cand  = ing_active & beat_cand;
  assign check_idle  = ing_active & ~beat_hdr & ~beat_cand;

  // ===========================================================================
  // Streams
  // ===========================================================================
  wire [       NSTREAM-1:0] port_tvalid;
  wire [    NSTREAM*64-1:0] port_tdata;
  wire [       NSTREAM-1:0] port_tlast;
  wire [       NSTREAM-1:0] port_tuser;
  wire [       NSTREAM-1:0] rank_keep;
  wire [NSTREAM*CAND_W-1:0] cand;
  wire [    `TQJ_ETA_W-1:0] eta_max;

  assign port_tvalid = {s_pf2_tvalid, s_pf1_tvalid, s_pf0_tvalid};
  assign port_tdata = {s_pf2_tdata, s_pf1_tdata, s_pf0_tdata};
  assign port_tlast = {s_pf2_tlast, s_pf1_tlast, s_pf0_tlast};
  assign port_tuser = {s_pf2_tuser, s_pf1_tuser, s_pf0_tuser};

  // The bank of the event's epoch holds from cycle 2 on, before the first
  // candidate beat reaches stage 1.
  assign eta_max = epoch ? cfg_bank1[`TQJ_CFG_ETA_MAX] : cfg_bank0[`TQJ_CFG_ETA_MAX];

  genvar s;
  generate
    for (s = 0; s < NSTREAM; s = s + 1) begin : g_port
      // rank 3j + s is kept while it is below NRANK
      localparam integer NKEEP = (NRANK - s + NSTREAM - 1) / NSTREAM;
      localparam [POS_W:0] POS_KEEP = NKEEP[POS_W:0];

      if (NKEEP >= CAND_POS) begin : g_all
        assign rank_keep[s] = 1'b1;
      end else if (NKEEP == 0) begin : g_none
        assign rank_keep[s] = 1'b0;
      end else begin : g_some
        assign rank_keep[s] = ({1'b0, beat_pos} < POS_KEEP);
      end

      tq_jm_ingress_port u_port (
          .clk       (clk),
          .rst_n     (rst_n),
          .s_tvalid  (port_tvalid[s]),
          .s_tdata   (port_tdata[s*64+:64]),
          .s_tlast   (port_tlast[s]),
          .s_tuser   (port_tuser[s]),
          .check_hdr (check_hdr),
          .check_cand(check_cand),
          .check_idle(check_idle),
          .last_beat (last_beat),
          .rank_keep (rank_keep[s]),
          .eta_max   (eta_max),
          .hdr_seen  (ing_hdr_seen[s]),
          .hdr_word  (ing_hdr_word[s*64+:64]),
          .proto_err (ing_proto_err[s]),
          .cand      (cand[s*CAND_W+:CAND_W]),
          .lane      (met_lanes[s*LANE_W+:LANE_W])
      );
    end
  endgenerate

  // ===========================================================================
  // Write groups
  // ===========================================================================
  // The beat is decoded into one registered enable per region and position,
  // so the fill bank sees flop outputs on both its enables and its data.
  reg [NGROUP-1:0] group_write_reg;
  reg              lane_valid_reg;

  genvar r;
  genvar j;
  generate
    for (r = 0; r < NREG; r = r + 1) begin : g_wr_region
      for (j = 0; j < NPOS; j = j + 1) begin : g_wr_pos
        localparam [REGION_W-1:0] REGION = r;
        localparam [POS_W-1:0] POS = j;

        always @(posedge clk) begin
          if (!rst_n) begin
            group_write_reg[r*NPOS+j] <= 1'b0;
          end else begin
            group_write_reg[r*NPOS+j] <= check_cand & (beat_region == REGION) & (beat_pos == POS);
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_valid_reg <= 1'b0;
    end else begin
      lane_valid_reg <= check_cand;
    end
  end

  assign met_lane_valid = lane_valid_reg;

  // ===========================================================================
  // Fill bank
  // ===========================================================================
  // Every slot is written exactly once per aligned frame, a null record for a
  // faulty beat, so the bank needs neither reset nor clear.  Beat b lands at
  // the end of cycle b + 2, so beat 46 is in place on cycle 49 when an engine
  // copies the bank.
  genvar k;
  generate
    for (r = 0; r < NREG; r = r + 1) begin : g_region
      for (k = 0; k < NRANK; k = k + 1) begin : g_rank
        localparam SLOT = NRANK * r + k;
        localparam GROUP = NPOS * r + k / NSTREAM;
        localparam LANE = k % NSTREAM;
        reg [CAND_W-1:0] slot_reg;

        always @(posedge clk) begin
          if (group_write_reg[GROUP]) begin
            slot_reg <= cand[LANE*CAND_W+:CAND_W];
          end
        end

        assign fill_bank[SLOT*CAND_W+:CAND_W] = slot_reg;
      end
    end
  endgenerate

endmodule
