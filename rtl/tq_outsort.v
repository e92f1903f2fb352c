// =============================================================================
// tq_outsort.v : region pT sort, truncation and output frame
// =============================================================================
`include "tq_defs.vh"

module tq_outsort (
    input  wire                    clk,
    input  wire                    rst_n,
    // only the sector phi centre is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `TQ_CFG_W-1:0] cfg_bank0,
    input  wire [   `TQ_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    out_start,
    input  wire [             2:0] out_region,
    // the event number is checked by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `TQ_TAG_W-1:0] out_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`TQ_CH_BUS_W-1:0] pp_ch,
    input  wire [`TQ_NE_BUS_W-1:0] pp_ne,
    input  wire                    out_hdr_valid,
    input  wire [            63:0] out_hdr_word,
    output wire                    m_pf0_tvalid,
    output wire [            63:0] m_pf0_tdata,
    output wire                    m_pf0_tlast,
    output wire                    m_pf0_tuser,
    output wire                    m_pf1_tvalid,
    output wire [            63:0] m_pf1_tdata,
    output wire                    m_pf1_tlast,
    output wire                    m_pf1_tuser,
    output wire                    m_pf2_tvalid,
    output wire [            63:0] m_pf2_tdata,
    output wire                    m_pf2_tlast,
    output wire                    m_pf2_tuser,
    output wire                    out_stat_valid,
    output wire [             5:0] out_stat_trunc
);

  // ===========================================================================
  // Sizes and candidate record
  // ===========================================================================
  localparam NCAND = `TQ_NCH + `TQ_NNE;
  localparam NSLOT = `TQ_NOUT;
  localparam NLANE = 3;
  localparam NGROUP = NSLOT / NLANE;
  localparam NREF = 7;
  localparam KEY_W = `TQ_PT_W;
  localparam META_W = 4;
  localparam GROUP_W = 3;
  localparam REGION_W = 3;

  // candidate record carried past the compares, local coordinates
  localparam ETA_LSB = 0;
  localparam PHI_LSB = ETA_LSB + `TQ_LOC_W;
  localparam ID_LSB = PHI_LSB + `TQ_LOC_W;
  localparam AUX_LSB = ID_LSB + `TQ_ID_W;
  localparam VTX_BIT = AUX_LSB + `TQ_Z0_W;
  localparam CHG_BIT = VTX_BIT + 1;
  localparam DATA_W = CHG_BIT + 1;

  // slot record: key, then candidate record
  localparam LANE_W = KEY_W + DATA_W;

  localparam integer LAST_GROUP = NGROUP - 1;
  localparam [GROUP_W-1:0] GROUP_LAST = LAST_GROUP[GROUP_W-1:0];
  localparam [GROUP_W-1:0] POS_LAST_BEAT = 6;
  localparam [GROUP_W-1:0] POS_LAST = 7;
  localparam [REGION_W-1:0] REGION_LAST = `TQ_NREG - 1;

  // ===========================================================================
  // Candidate unpack
  // ===========================================================================
  wire [       NCAND-1:0] cand_elig;
  wire [ NCAND*KEY_W-1:0] cand_key;
  wire [NCAND*DATA_W-1:0] cand_data;

  genvar i;
  generate
    for (i = 0; i < `TQ_NCH; i = i + 1) begin : g_ch
      wire [`TQ_CH_W-1:0] ch;
      assign ch = pp_ch[i*`TQ_CH_W+:`TQ_CH_W];
      assign cand_elig[i] = ch[`TQ_CH_VALID] & ch[`TQ_CH_CORE];
      assign cand_key[i*KEY_W+:KEY_W] = ch[`TQ_CH_PT];
      assign cand_data[i*DATA_W+:DATA_W] = {
        1'b1, ch[`TQ_CH_VTX], ch[`TQ_CH_Z0], ch[`TQ_CH_ID], ch[`TQ_CH_PHI], ch[`TQ_CH_ETA]
      };
    end

    for (i = 0; i < `TQ_NNE; i = i + 1) begin : g_ne
      localparam INDEX = `TQ_NCH + i;
      wire [`TQ_NE_W-1:0] ne;
      assign ne = pp_ne[i*`TQ_NE_W+:`TQ_NE_W];
      assign cand_elig[INDEX] = ne[`TQ_NE_VALID] & ne[`TQ_NE_CORE] & (|ne[`TQ_NE_PT]);
      assign cand_key[INDEX*KEY_W+:KEY_W] = ne[`TQ_NE_PT];
      assign cand_data[INDEX*DATA_W+:DATA_W] = {
        1'b0,
        1'b0,
        {(`TQ_Z0_W - `TQ_W_W) {1'b0}},
        ne[`TQ_NE_WEIGHT],
        ne[`TQ_NE_ID],
        ne[`TQ_NE_PHI],
        ne[`TQ_NE_ETA]
      };
    end
  endgenerate

  // ===========================================================================
  // Ranking
  // ===========================================================================
  wire                    rank_done;
  // eligibility already reaches the slots through slot_sel
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       NCAND-1:0] rank_elig;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ NCAND*KEY_W-1:0] rank_key;
  wire [NCAND*DATA_W-1:0] rank_data;
  wire [      META_W-1:0] rank_meta;
  wire [ NSLOT*NCAND-1:0] slot_sel;
  wire [       NSLOT-1:0] slot_valid;
  wire [             5:0] rank_trunc;

  tq_outsort_rank #(
      .NCAND (NCAND),
      .NSLOT (NSLOT),
      .NREF  (NREF),
      .KEY_W (KEY_W),
      .DATA_W(DATA_W),
      .META_W(META_W)
  ) u_rank (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (out_start),
      .elig_in   (cand_elig),
      .key_in    (cand_key),
      .data_in   (cand_data),
      .meta_in   ({out_tag[`TQ_TAG_EPOCH], out_region}),
      .done      (rank_done),
      .elig_out  (rank_elig),
      .key_out   (rank_key),
      .data_out  (rank_data),
      .meta_out  (rank_meta),
      .slot_sel  (slot_sel),
      .slot_valid(slot_valid),
      .trunc     (rank_trunc)
  );

  assign out_stat_valid = rank_done;
  assign out_stat_trunc = rank_trunc;

  // ===========================================================================
  // Slot select, three slots a cycle
  // ===========================================================================
  reg                pick_active_reg;
  reg  [GROUP_W-1:0] pick_group_reg;
  wire               pick_en;
  wire [GROUP_W-1:0] pick_group;

  assign pick_en    = rank_done | pick_active_reg;
  assign pick_group = rank_done ? {GROUP_W{1'b0}} : pick_group_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_active_reg <= 1'b0;
      pick_group_reg  <= {GROUP_W{1'b0}};
    end else if (pick_en) begin
      pick_active_reg <= (pick_group != GROUP_LAST);
      pick_group_reg  <= pick_group + 1'b1;
    end
  end

  // every candidate field laid out bit-major, so each lane bit is one OR
  wire [LANE_W*NCAND-1:0] cand_bits;

  genvar b;
  generate
    for (i = 0; i < NCAND; i = i + 1) begin : g_bits
      for (b = 0; b < LANE_W; b = b + 1) begin : g_bit
        if (b < KEY_W) begin : g_key
          assign cand_bits[b*NCAND+i] = rank_key[i*KEY_W+b];
        end else begin : g_data
          assign cand_bits[b*NCAND+i] = rank_data[i*DATA_W+b-KEY_W];
        end
      end
    end
  endgenerate

  wire [NLANE*LANE_W-1:0] lane_word;
  wire [       NLANE-1:0] lane_valid;

  generate
    for (i = 0; i < NLANE; i = i + 1) begin : g_lane
      wire [NCAND-1:0] row;
      assign row = slot_sel[(pick_group*NLANE+i)*NCAND+:NCAND];
      assign lane_valid[i] = slot_valid[pick_group*NLANE+i];
      for (b = 0; b < LANE_W; b = b + 1) begin : g_or
        assign lane_word[i*LANE_W+b] = |(row & cand_bits[b*NCAND+:NCAND]);
      end
    end
  endgenerate

  // ===========================================================================
  // Slot buffer
  // ===========================================================================
  // Group g of a region is written seven cycles before it is sent and is
  // overwritten by the next region one cycle after, so one buffer suffices.
  reg [ NSLOT*LANE_W-1:0] slot_reg;
  reg [        NSLOT-1:0] slot_ok_reg;
  reg [NGROUP*META_W-1:0] group_meta_reg;

  genvar g;
  generate
    for (g = 0; g < NGROUP; g = g + 1) begin : g_group
      wire write;
      assign write = pick_en & (pick_group == g);

      always @(posedge clk) begin
        if (!rst_n) begin
          slot_ok_reg[g*NLANE+:NLANE] <= {NLANE{1'b0}};
        end else if (write) begin
          slot_ok_reg[g*NLANE+:NLANE] <= lane_valid;
        end
      end

      always @(posedge clk) begin
        if (write) begin
          group_meta_reg[g*META_W+:META_W] <= rank_meta;
        end
      end

      for (i = 0; i < NLANE; i = i + 1) begin : g_entry
        always @(posedge clk) begin
          if (write) begin
            slot_reg[(g*NLANE+i)*LANE_W+:LANE_W] <= lane_word[i*LANE_W+:LANE_W];
          end
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Frame sequence
  // ===========================================================================
  // seq_region_reg and seq_pos_reg name the beat loaded on this cycle.  Beat
  // 1 + 8r + p carries group p of region r for p below 6.
  reg                 seq_active_reg;
  reg  [REGION_W-1:0] seq_region_reg;
  reg  [ GROUP_W-1:0] seq_pos_reg;
  wire                seq_data;
  wire                seq_end;

  assign seq_data = seq_active_reg & (seq_pos_reg <= GROUP_LAST);
  assign seq_end  = (seq_region_reg == REGION_LAST) & (seq_pos_reg == POS_LAST_BEAT);

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_active_reg <= 1'b0;
      seq_region_reg <= {REGION_W{1'b0}};
      seq_pos_reg    <= {GROUP_W{1'b0}};
    end else if (out_hdr_valid) begin
      seq_active_reg <= 1'b1;
      seq_region_reg <= {REGION_W{1'b0}};
      seq_pos_reg    <= {GROUP_W{1'b0}};
    end else if (seq_active_reg) begin
      seq_active_reg <= ~seq_end;
      seq_pos_reg    <= seq_pos_reg + 1'b1;
      if (seq_pos_reg == POS_LAST) begin
        seq_region_reg <= seq_region_reg + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Global coordinates
  // ===========================================================================
  wire       [    META_W-1:0] rd_meta;
  wire       [  REGION_W-1:0] rd_region;
  wire                        rd_epoch;
  wire       [`TQ_GPHI_W-1:0] sector_phi;
  reg signed [`TQ_GETA_W-1:0] eta_ctr;
  reg signed [`TQ_GETA_W-1:0] phi_ctr;

  assign rd_meta    = group_meta_reg[seq_pos_reg*META_W+:META_W];
  assign rd_region  = rd_meta[REGION_W-1:0];
  assign rd_epoch   = rd_meta[REGION_W];
  assign sector_phi = rd_epoch ? cfg_bank1[`TQ_CFG_PHI_CTR] : cfg_bank0[`TQ_CFG_PHI_CTR];

  always @(*) begin
    case (rd_region)
      3'd0: begin
        eta_ctr = `TQ_ETA_CTR0;
        phi_ctr = `TQ_PHI_OFS0;
      end
      3'd1: begin
        eta_ctr = `TQ_ETA_CTR0;
        phi_ctr = `TQ_PHI_OFS1;
      end
      3'd2: begin
        eta_ctr = `TQ_ETA_CTR0;
        phi_ctr = `TQ_PHI_OFS2;
      end
      3'd3: begin
        eta_ctr = `TQ_ETA_CTR1;
        phi_ctr = `TQ_PHI_OFS0;
      end
      3'd4: begin
        eta_ctr = `TQ_ETA_CTR1;
        phi_ctr = `TQ_PHI_OFS1;
      end
      default: begin
        eta_ctr = `TQ_ETA_CTR1;
        phi_ctr = `TQ_PHI_OFS2;
      end
    endcase
  end

  // ===========================================================================
  // Output words
  // ===========================================================================
  localparam signed [`TQ_GETA_W:0] PHI_HIGH = `TQ_PHI_HALF;
  localparam signed [`TQ_GETA_W:0] PHI_LOW = -`TQ_PHI_HALF;
  localparam signed [`TQ_GETA_W:0] PHI_TURN = `TQ_PHI_PERIOD;

  wire [NLANE*64-1:0] beat_word;

  generate
    for (i = 0; i < NLANE; i = i + 1) begin : g_word
      wire        [    LANE_W-1:0] entry;
      wire                         entry_ok;
      wire        [     KEY_W-1:0] pt;
      wire        [    DATA_W-1:0] data;
      wire        [ `TQ_LOC_W-1:0] leta;
      wire        [ `TQ_LOC_W-1:0] lphi;
      wire        [`TQ_GETA_W-1:0] eta;
      wire signed [  `TQ_GETA_W:0] phi_sum;
      // a wrapped phi always fits the 11-bit field
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [  `TQ_GETA_W:0] phi_wrap;
      /* verilator lint_on UNUSEDSIGNAL */
      wire                         charged;
      wire                         vtx;
      wire        [  `TQ_Z0_W-1:0] aux;
      wire        [          63:0] word;

      assign entry = slot_reg[(seq_pos_reg*NLANE+i)*LANE_W+:LANE_W];
      assign entry_ok = slot_ok_reg[seq_pos_reg*NLANE+i];
      assign pt = entry[KEY_W-1:0];
      assign data = entry[KEY_W+:DATA_W];
      assign leta = data[ETA_LSB+:`TQ_LOC_W];
      assign lphi = data[PHI_LSB+:`TQ_LOC_W];
      assign aux = data[AUX_LSB+:`TQ_Z0_W];
      assign charged = data[CHG_BIT];
      assign vtx = data[VTX_BIT] & charged;

      assign eta = {{(`TQ_GETA_W - `TQ_LOC_W) {leta[`TQ_LOC_W-1]}}, leta} + eta_ctr;
      assign phi_sum = $signed(
          {{(`TQ_GETA_W + 1 - `TQ_LOC_W) {lphi[`TQ_LOC_W-1]}}, lphi}
      ) + $signed(
          {phi_ctr[`TQ_GETA_W-1], phi_ctr}
      ) + $signed(
          {{(`TQ_GETA_W + 1 - `TQ_GPHI_W) {sector_phi[`TQ_GPHI_W-1]}}, sector_phi}
      );
      assign phi_wrap = (phi_sum >= PHI_HIGH) ? phi_sum - PHI_TURN :
          (phi_sum < PHI_LOW) ? phi_sum + PHI_TURN : phi_sum;

      assign word[`TQ_OUT_PT] = pt;
      assign word[`TQ_OUT_ETA] = eta;
      assign word[`TQ_OUT_PHI] = phi_wrap[`TQ_GPHI_W-1:0];
      assign word[`TQ_OUT_ID] = data[ID_LSB+:`TQ_ID_W];
      assign word[`TQ_OUT_WEIGHT] = charged ? {`TQ_W_W{vtx}} : aux[`TQ_W_W-1:0];
      assign word[`TQ_OUT_VTX] = vtx;
      assign word[`TQ_OUT_Z0] = charged ? aux : {`TQ_Z0_W{1'b0}};
      assign word[63:59] = 5'd0;

      assign beat_word[i*64+:64] = entry_ok ? word : 64'd0;
    end
  endgenerate

  // ===========================================================================
  // Stream registers
  // ===========================================================================
  reg [   NLANE-1:0] tvalid_reg;
  reg [NLANE*64-1:0] tdata_reg;
  reg                tlast_reg;
  reg                tuser_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tvalid_reg <= {NLANE{1'b0}};
      tdata_reg  <= {NLANE * 64{1'b0}};
      tlast_reg  <= 1'b0;
      tuser_reg  <= 1'b0;
    end else if (out_hdr_valid) begin
      tvalid_reg <= {NLANE{1'b1}};
      tdata_reg  <= {NLANE{out_hdr_word}};
      tlast_reg  <= 1'b0;
      tuser_reg  <= 1'b1;
    end else if (seq_data) begin
      tvalid_reg <= {NLANE{1'b1}};
      tdata_reg  <= beat_word;
      tlast_reg  <= seq_region_reg == REGION_LAST && seq_pos_reg == GROUP_LAST;
      tuser_reg  <= 1'b0;
    end else begin
      tvalid_reg <= {NLANE{1'b0}};
      tdata_reg  <= {NLANE * 64{1'b0}};
      tlast_reg  <= 1'b0;
      tuser_reg  <= 1'b0;
    end
  end

  assign m_pf0_tvalid = tvalid_reg[0];
  assign m_pf0_tdata  = tdata_reg[0+:64];
  assign m_pf0_tlast  = tlast_reg;
  assign m_pf0_tuser  = tuser_reg;
  assign m_pf1_tvalid = tvalid_reg[1];
  assign m_pf1_tdata  = tdata_reg[64+:64];
  assign m_pf1_tlast  = tlast_reg;
  assign m_pf1_tuser  = tuser_reg;
  assign m_pf2_tvalid = tvalid_reg[2];
  assign m_pf2_tdata  = tdata_reg[128+:64];
  assign m_pf2_tlast  = tlast_reg;
  assign m_pf2_tuser  = tuser_reg;

endmodule
