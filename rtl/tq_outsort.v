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
    input  wire [`TQ_REGION_W-1:0] out_region,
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
    output wire [ `TQ_TRUNC_W-1:0] out_stat_trunc
);

  // ===========================================================================
  // Sizes and candidate record
  // ===========================================================================
  localparam NCAND = `TQ_NCH + `TQ_NNE;
  localparam NSLOT = `TQ_NOUT;
  localparam NLANE = 3;
  localparam NGROUP = NSLOT / NLANE;
  localparam NREF = 7;
  localparam NSTEP_SCHED = (`TQ_NCH_FULL + `TQ_NNE_FULL + NREF - 1) / NREF;
  localparam KEY_W = `TQ_PT_W;
  localparam META_W = `TQ_REGION_W + 1;
  localparam GROUP_W = $clog2(NGROUP + 1);
  localparam RANK_TRUNC_W = $clog2(NCAND + 1);
  localparam NCOLUMN = 3;
  localparam WORD_W = 64;
  localparam PHI_W = `TQ_GETA_W + 1;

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

  // lane stage tail: the record above phi, carried unchanged
  localparam TAIL_W = DATA_W - ID_LSB;
  localparam TAIL_AUX = AUX_LSB - ID_LSB;
  localparam TAIL_VTX = VTX_BIT - ID_LSB;
  localparam TAIL_CHG = CHG_BIT - ID_LSB;

  localparam integer LAST_GROUP = NGROUP - 1;
  localparam integer LAST_POS = `TQ_REGION_CYC - 1;
  localparam integer LAST_REGION = `TQ_NREG - 1;
  localparam [GROUP_W-1:0] GROUP_LAST = LAST_GROUP[GROUP_W-1:0];
  localparam [GROUP_W-1:0] POS_LAST = LAST_POS[GROUP_W-1:0];
  localparam [GROUP_W-1:0] POS_SECOND = 1;
  localparam [`TQ_REGION_W-1:0] REGION_LAST = LAST_REGION[`TQ_REGION_W-1:0];
  localparam [`TQ_REGION_W-1:0] ROW_START = NCOLUMN;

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
  // eligibility already reaches the slots through lane_sel
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       NCAND-1:0] rank_elig;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ NCAND*KEY_W-1:0] rank_key;
  wire [NCAND*DATA_W-1:0] rank_data;
  wire [      META_W-1:0] rank_meta;
  wire [ NLANE*NCAND-1:0] lane_sel;
  wire [       NLANE-1:0] lane_valid;
  wire [RANK_TRUNC_W-1:0] rank_trunc;
  wire [     GROUP_W-1:0] pick_group;

  tq_outsort_rank #(
      .NCAND    (NCAND),
      .NSLOT    (NSLOT),
      .NLANE    (NLANE),
      .NREF     (NREF),
      .NSTEP_MIN(NSTEP_SCHED),
      .KEY_W    (KEY_W),
      .DATA_W   (DATA_W),
      .META_W   (META_W),
      .GROUP_W  (GROUP_W)
  ) u_rank (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (out_start),
      .elig_in   (cand_elig),
      .key_in    (cand_key),
      .data_in   (cand_data),
      .meta_in   ({out_tag[`TQ_TAG_EPOCH], out_region}),
      .group     (pick_group),
      .done      (rank_done),
      .elig_out  (rank_elig),
      .key_out   (rank_key),
      .data_out  (rank_data),
      .meta_out  (rank_meta),
      .lane_sel  (lane_sel),
      .lane_valid(lane_valid),
      .trunc     (rank_trunc)
  );

  assign out_stat_valid = rank_done;

  // Reduced capacities count fewer candidates than the status field holds
  generate
    if (RANK_TRUNC_W < `TQ_TRUNC_W) begin : g_trunc_pad
      assign out_stat_trunc = {{(`TQ_TRUNC_W - RANK_TRUNC_W) {1'b0}}, rank_trunc};
    end else begin : g_trunc_full
      assign out_stat_trunc = rank_trunc;
    end
  endgenerate

  // ===========================================================================
  // Slot select, three slots a cycle
  // ===========================================================================
  reg pick_active_reg;
  reg [GROUP_W-1:0] pick_group_reg;
  wire pick_en;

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

  generate
    for (i = 0; i < NLANE; i = i + 1) begin : g_lane
      for (b = 0; b < LANE_W; b = b + 1) begin : g_or
        assign lane_word[i*LANE_W+b] = |(lane_sel[i*NCAND+:NCAND] & cand_bits[b*NCAND+:NCAND]);
      end
    end
  endgenerate

  // ===========================================================================
  // Region phi base
  // ===========================================================================
  // C_phi(j) + P is added once a region, so the output stage only adds lphi.
  wire        [`TQ_REGION_W-1:0] pick_region;
  wire                           pick_epoch;
  wire        [  `TQ_GPHI_W-1:0] sector_phi;
  reg signed  [       PHI_W-1:0] column_phi;
  wire signed [       PHI_W-1:0] pick_base;

  assign pick_region = rank_meta[`TQ_REGION_W-1:0];
  assign pick_epoch  = rank_meta[`TQ_REGION_W];
  assign sector_phi  = pick_epoch ? cfg_bank1[`TQ_CFG_PHI_CTR] : cfg_bank0[`TQ_CFG_PHI_CTR];

  always @(*) begin
    case (pick_region)
      0, 3: column_phi = `TQ_PHI_OFS0;
      1, 4: column_phi = `TQ_PHI_OFS1;
      default: column_phi = `TQ_PHI_OFS2;
    endcase
  end

  assign pick_base = $signed(
      {{(PHI_W - `TQ_GPHI_W) {sector_phi[`TQ_GPHI_W-1]}}, sector_phi}
  ) + column_phi;

  // ===========================================================================
  // Slot buffer
  // ===========================================================================
  // Group g of a region is written six cycles before it is read and is
  // overwritten by the next region two cycles after, so one buffer suffices.
  reg [       NSLOT*LANE_W-1:0] slot_reg;
  reg [              NSLOT-1:0] slot_ok_reg;
  reg [NGROUP*`TQ_REGION_W-1:0] group_region_reg;
  reg [       NGROUP*PHI_W-1:0] group_base_reg;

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
          slot_reg[g*NLANE*LANE_W+:NLANE*LANE_W]         <= lane_word;
          group_region_reg[g*`TQ_REGION_W+:`TQ_REGION_W] <= pick_region;
          group_base_reg[g*PHI_W+:PHI_W]                 <= pick_base;
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Frame sequence
  // ===========================================================================
  // Group p of region r is read on cycle 8r + p of the frame and leaves on
  // beat 1 + 8r + p.  The header cycle reads group 0 itself, so the counter
  // restarts at position 1.
  reg                     seq_active_reg;
  reg  [`TQ_REGION_W-1:0] seq_region_reg;
  reg  [     GROUP_W-1:0] seq_pos_reg;
  wire [`TQ_REGION_W-1:0] read_region;
  wire [     GROUP_W-1:0] read_pos;
  wire                    read_data;
  wire                    read_last;

  assign read_region = out_hdr_valid ? {`TQ_REGION_W{1'b0}} : seq_region_reg;
  assign read_pos    = out_hdr_valid ? {GROUP_W{1'b0}} : seq_pos_reg;
  assign read_data   = out_hdr_valid | (seq_active_reg & (seq_pos_reg <= GROUP_LAST));
  assign read_last   = (read_region == REGION_LAST) & (read_pos == GROUP_LAST);

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_active_reg <= 1'b0;
      seq_region_reg <= {`TQ_REGION_W{1'b0}};
      seq_pos_reg    <= {GROUP_W{1'b0}};
    end else if (out_hdr_valid) begin
      seq_active_reg <= 1'b1;
      seq_region_reg <= {`TQ_REGION_W{1'b0}};
      seq_pos_reg    <= POS_SECOND;
    end else if (seq_active_reg) begin
      seq_active_reg <= ~read_last;
      seq_pos_reg    <= seq_pos_reg + 1'b1;
      if (seq_pos_reg == POS_LAST) begin
        seq_region_reg <= seq_region_reg + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Group read
  // ===========================================================================
  // Positions 6 and 7 and idle cycles select no group and read zero.
  wire    [      NGROUP-1:0] read_hit;
  reg     [NLANE*LANE_W-1:0] read_entry;
  reg     [       NLANE-1:0] read_ok;
  reg     [`TQ_REGION_W-1:0] rd_region;
  reg     [       PHI_W-1:0] read_base;
  wire                       read_row;
  integer                    n;

  generate
    for (g = 0; g < NGROUP; g = g + 1) begin : g_hit
      localparam [GROUP_W-1:0] POS = g[GROUP_W-1:0];
      assign read_hit[g] = read_data & (read_pos == POS);
    end
  endgenerate

  always @(*) begin
    read_entry = {NLANE * LANE_W{1'b0}};
    read_ok    = {NLANE{1'b0}};
    rd_region  = {`TQ_REGION_W{1'b0}};
    read_base  = {PHI_W{1'b0}};
    for (n = 0; n < NGROUP; n = n + 1) begin
      read_entry = read_entry |
          ({NLANE * LANE_W{read_hit[n]}} & slot_reg[n*NLANE*LANE_W+:NLANE*LANE_W]);
      read_ok = read_ok | ({NLANE{read_hit[n]}} & slot_ok_reg[n*NLANE+:NLANE]);
      rd_region = rd_region |
          ({`TQ_REGION_W{read_hit[n]}} & group_region_reg[n*`TQ_REGION_W+:`TQ_REGION_W]);
      read_base = read_base | ({PHI_W{read_hit[n]}} & group_base_reg[n*PHI_W+:PHI_W]);
    end
  end

  assign read_row = (rd_region >= ROW_START);

  // ===========================================================================
  // Lane stage, global coordinates
  // ===========================================================================
  localparam signed [`TQ_GETA_W-1:0] ETA_LOW = `TQ_ETA_CTR0;
  localparam signed [`TQ_GETA_W-1:0] ETA_HIGH = `TQ_ETA_CTR1;
  localparam signed [PHI_W-1:0] PHI_HIGH = `TQ_PHI_HALF;
  localparam signed [PHI_W-1:0] PHI_LOW = -`TQ_PHI_HALF;
  localparam [`TQ_GPHI_W-1:0] PHI_TURN = `TQ_PHI_PERIOD;

  reg lane_data_reg;
  reg lane_last_reg;
  reg [NLANE-1:0] lane_ok_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_data_reg <= 1'b0;
      lane_last_reg <= 1'b0;
      lane_ok_reg   <= {NLANE{1'b0}};
    end else begin
      lane_data_reg <= read_data;
      lane_last_reg <= read_data & read_last;
      lane_ok_reg   <= read_ok;
    end
  end

  wire [NLANE*WORD_W-1:0] beat_word;

  generate
    for (i = 0; i < NLANE; i = i + 1) begin : g_word
      wire        [    LANE_W-1:0] entry;
      wire        [    DATA_W-1:0] data;
      wire        [ `TQ_LOC_W-1:0] leta;
      wire        [ `TQ_LOC_W-1:0] lphi;
      wire signed [`TQ_GETA_W-1:0] eta;
      wire signed [     PHI_W-1:0] phi;
      reg         [     KEY_W-1:0] pt_reg;
      reg         [`TQ_GETA_W-1:0] eta_reg;
      reg signed  [     PHI_W-1:0] phi_reg;
      reg         [    TAIL_W-1:0] tail_reg;
      wire                         phi_high;
      wire                         phi_low;
      wire        [`TQ_GPHI_W-1:0] phi_down;
      wire        [`TQ_GPHI_W-1:0] phi_up;
      wire        [`TQ_GPHI_W-1:0] phi_out;
      wire        [  `TQ_ID_W-1:0] id;
      wire        [  `TQ_Z0_W-1:0] aux;
      wire                         charged;
      wire                         vtx;
      reg         [    WORD_W-1:0] word;

      assign entry = read_entry[i*LANE_W+:LANE_W];
      assign data = entry[KEY_W+:DATA_W];
      assign leta = data[ETA_LSB+:`TQ_LOC_W];
      assign lphi = data[PHI_LSB+:`TQ_LOC_W];

      assign eta = $signed(
          {{(`TQ_GETA_W - `TQ_LOC_W) {leta[`TQ_LOC_W-1]}}, leta}
      ) + (read_row ? ETA_HIGH : ETA_LOW);
      assign phi = $signed({{(PHI_W - `TQ_LOC_W) {lphi[`TQ_LOC_W-1]}}, lphi}) + $signed(read_base);

      always @(posedge clk) begin
        pt_reg   <= entry[KEY_W-1:0];
        eta_reg  <= eta;
        phi_reg  <= phi;
        tail_reg <= data[ID_LSB+:TAIL_W];
      end

      // phi wrap, both corrections beside the range compares
      assign phi_high = (phi_reg >= PHI_HIGH);
      assign phi_low  = (phi_reg < PHI_LOW);
      assign phi_down = phi_reg[`TQ_GPHI_W-1:0] - PHI_TURN;
      assign phi_up   = phi_reg[`TQ_GPHI_W-1:0] + PHI_TURN;
      assign phi_out  = phi_high ? phi_down : phi_low ? phi_up : phi_reg[`TQ_GPHI_W-1:0];

      assign id       = tail_reg[`TQ_ID_W-1:0];
      assign aux      = tail_reg[TAIL_AUX+:`TQ_Z0_W];
      assign charged  = tail_reg[TAIL_CHG];
      assign vtx      = tail_reg[TAIL_VTX] & charged;

      always @(*) begin
        word                 = {WORD_W{1'b0}};
        word[`TQ_OUT_PT]     = pt_reg;
        word[`TQ_OUT_ETA]    = eta_reg;
        word[`TQ_OUT_PHI]    = phi_out;
        word[`TQ_OUT_ID]     = id;
        word[`TQ_OUT_WEIGHT] = charged ? {`TQ_W_W{vtx}} : aux[`TQ_W_W-1:0];
        word[`TQ_OUT_VTX]    = vtx;
        word[`TQ_OUT_Z0]     = charged ? aux : {`TQ_Z0_W{1'b0}};
      end

      assign beat_word[i*WORD_W+:WORD_W] = lane_ok_reg[i] ? word : {WORD_W{1'b0}};
    end
  endgenerate

  // ===========================================================================
  // Stream registers
  // ===========================================================================
  reg [       NLANE-1:0] tvalid_reg;
  reg [NLANE*WORD_W-1:0] tdata_reg;
  reg                    tlast_reg;
  reg                    tuser_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tvalid_reg <= {NLANE{1'b0}};
      tdata_reg  <= {NLANE * WORD_W{1'b0}};
      tlast_reg  <= 1'b0;
      tuser_reg  <= 1'b0;
    end else if (out_hdr_valid) begin
      tvalid_reg <= {NLANE{1'b1}};
      tdata_reg  <= {NLANE{out_hdr_word}};
      tlast_reg  <= 1'b0;
      tuser_reg  <= 1'b1;
    end else if (lane_data_reg) begin
      tvalid_reg <= {NLANE{1'b1}};
      tdata_reg  <= beat_word;
      tlast_reg  <= lane_last_reg;
      tuser_reg  <= 1'b0;
    end else begin
      tvalid_reg <= {NLANE{1'b0}};
      tdata_reg  <= {NLANE * WORD_W{1'b0}};
      tlast_reg  <= 1'b0;
      tuser_reg  <= 1'b0;
    end
  end

  assign m_pf0_tvalid = tvalid_reg[0];
  assign m_pf0_tdata  = tdata_reg[0+:WORD_W];
  assign m_pf0_tlast  = tlast_reg;
  assign m_pf0_tuser  = tuser_reg;
  assign m_pf1_tvalid = tvalid_reg[1];
  assign m_pf1_tdata  = tdata_reg[WORD_W+:WORD_W];
  assign m_pf1_tlast  = tlast_reg;
  assign m_pf1_tuser  = tuser_reg;
  assign m_pf2_tvalid = tvalid_reg[2];
  assign m_pf2_tdata  = tdata_reg[2*WORD_W+:WORD_W];
  assign m_pf2_tlast  = tlast_reg;
  assign m_pf2_tuser  = tuser_reg;

endmodule
