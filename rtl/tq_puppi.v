// =============================================================================
// tq_puppi.v : PUPPI weighting of a region's neutrals
// =============================================================================
`include "tq_defs.vh"

module tq_puppi (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [   `TQ_CFG_W-1:0] cfg_bank0,
    input  wire [   `TQ_CFG_W-1:0] cfg_bank1,
    input  wire                    puppi_start,
    input  wire [`TQ_REGION_W-1:0] puppi_region,
    input  wire [   `TQ_TAG_W-1:0] puppi_tag,
    input  wire [`TQ_CH_BUS_W-1:0] va_ch,
    input  wire [`TQ_NE_BUS_W-1:0] va_ne,
    output wire                    pp_valid,
    output wire [`TQ_REGION_W-1:0] pp_region,
    output wire [   `TQ_TAG_W-1:0] pp_tag,
    output wire [`TQ_CH_BUS_W-1:0] pp_ch,
    output wire [`TQ_NE_BUS_W-1:0] pp_ne
);

  // ===========================================================================
  // Schedule, in cycles after puppi_start
  // ===========================================================================
  localparam LATENCY = `TQ_T_OUT_IN - `TQ_T_PUPPI_IN;
  localparam SLOTS = `TQ_REGION_CYC;
  localparam CH_LANES = 3;
  localparam FIN_LANES = 4;
  localparam FIN_GROUPS = (`TQ_NNE + FIN_LANES - 1) / FIN_LANES;
  localparam PAIR_DEPTH = 6;
  localparam PAIR_CONE_STAGE = 3;
  localparam FIN_DEPTH = 11;
  localparam FIN_CDF_STAGE = 7;

  // Pair stage n of slot s runs on cycle T_STREAM + s + n - 1 and finishing
  // stage n of group g on cycle T_FIN + g + n.
  localparam T_STREAM = 1;
  localparam T_CONE = T_STREAM + PAIR_CONE_STAGE - 2;
  localparam T_ACC = T_STREAM + PAIR_DEPTH + 1;
  localparam T_FIN = T_ACC + SLOTS;
  localparam T_CDF = T_FIN + FIN_CDF_STAGE - 1;
  // Group g lands on cycle T_WRITE + g + 1. The last group lands one cycle
  // before pp_valid and the next region's first one cycle after it, so the
  // output register needs no second bank.
  localparam T_WRITE = T_FIN + 1 + FIN_DEPTH;
  localparam CHAIN = (LATENCY + SLOTS - 1) / SLOTS;

  // ===========================================================================
  // Record and configuration fields
  // ===========================================================================
  localparam CH_W = `TQ_CH_W;
  localparam NE_W = `TQ_NE_W;
  localparam NCH = `TQ_NCH;
  localparam NNE = `TQ_NNE;
  localparam NFIN = FIN_GROUPS * FIN_LANES;
  localparam ACC_W = `TQ_ACC_W;
  localparam CONE_W = `TQ_CONE_W;
  localparam RSQ_W = 2 * CONE_W;
  localparam REGION_W = `TQ_REGION_W;
  localparam ID_W = REGION_W + `TQ_TAG_W;
  localparam EXP_Q_W = 5;
  localparam MANT_W = 8;
  localparam FWD_W = `TQ_GETA_W - 1;
  localparam IRMS_W = 8;
  localparam CDF_W = `TQ_CDF_N * `TQ_CDF_EW;
  localparam FIN_ENTRY_W = ACC_W + NE_W;

  // finishing parameters as captured with the region
  localparam FP_ETA_FWD = 0;
  localparam FP_C_MED = FP_ETA_FWD + FWD_W;
  localparam FP_C_IRMS = FP_C_MED + `TQ_ALPHA_W;
  localparam FP_C_PTCUT = FP_C_IRMS + IRMS_W;
  localparam FP_F_MED = FP_C_PTCUT + `TQ_PT_W;
  localparam FP_F_IRMS = FP_F_MED + `TQ_ALPHA_W;
  localparam FP_F_PTCUT = FP_F_IRMS + IRMS_W;
  localparam FP_CDF = FP_F_PTCUT + `TQ_PT_W;
  localparam FP_W = FP_CDF + CDF_W;

  // ===========================================================================
  // Region phase
  // ===========================================================================
  // Bit k marks the region that started k cycles ago. Regions start at least
  // SLOTS cycles apart, so each bit names exactly one region.
  reg  [LATENCY:1] phase_reg;
  wire [LATENCY:0] phase;

  assign phase = {phase_reg, puppi_start};

  always @(posedge clk) begin
    if (!rst_n) phase_reg <= {LATENCY{1'b0}};
    else phase_reg <= phase[LATENCY-1:0];
  end

  assign pp_valid = phase_reg[LATENCY];

  // ===========================================================================
  // Configuration capture
  // ===========================================================================
  // Only the PUPPI fields of the bank are read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`TQ_CFG_W-1:0] cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     FP_W-1:0] fin_cfg_next;

  assign cfg = puppi_tag[`TQ_TAG_EPOCH] ? cfg_bank1 : cfg_bank0;
  assign fin_cfg_next = {
    cfg[`TQ_CFG_CDF_HI:`TQ_CFG_CDF_LO],
    cfg[`TQ_CFG_F_PTCUT],
    cfg[`TQ_CFG_F_IRMS],
    cfg[`TQ_CFG_F_MED],
    cfg[`TQ_CFG_C_PTCUT],
    cfg[`TQ_CFG_C_IRMS],
    cfg[`TQ_CFG_C_MED],
    cfg[`TQ_CFG_ETA_FWD]
  };

  reg [CONE_W-1:0] rmin_reg;
  reg [CONE_W-1:0] rmax_reg;
  reg [ RSQ_W-1:0] rmin_sq_reg;
  reg [ RSQ_W-1:0] rmax_sq_reg;

  always @(posedge clk) begin
    if (phase[0]) begin
      rmin_reg <= cfg[`TQ_CFG_R_PMIN];
      rmax_reg <= cfg[`TQ_CFG_R_PMAX];
    end
    if (phase[T_CONE]) begin
      rmin_sq_reg <= rmin_reg * rmin_reg;
      rmax_sq_reg <= rmax_reg * rmax_reg;
    end
  end

  // ===========================================================================
  // Region chains
  // ===========================================================================
  // Stage k holds a region from cycle k * SLOTS + 1 to (k + 1) * SLOTS.
  reg [CHAIN*NCH*CH_W-1:0] ch_chain_reg;
  reg [    CHAIN*ID_W-1:0] id_chain_reg;
  reg [    2*NNE*NE_W-1:0] ne_chain_reg;
  reg [        3*FP_W-1:0] fp_chain_reg;
  reg [         CDF_W-1:0] cdf_reg;

  genvar stage;
  generate
    for (stage = 0; stage < CHAIN; stage = stage + 1) begin : g_chain
      if (stage == 0) begin : g_head
        always @(posedge clk) begin
          if (phase[0]) begin
            ch_chain_reg[0+:NCH*CH_W] <= va_ch;
            id_chain_reg[0+:ID_W]     <= {puppi_tag, puppi_region};
          end
        end
      end else begin : g_next
        always @(posedge clk) begin
          if (phase[stage*SLOTS]) begin
            ch_chain_reg[stage*NCH*CH_W+:NCH*CH_W] <= ch_chain_reg[(stage-1)*NCH*CH_W+:NCH*CH_W];
            id_chain_reg[stage*ID_W+:ID_W]         <= id_chain_reg[(stage-1)*ID_W+:ID_W];
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (phase[0]) begin
      ne_chain_reg[0+:NNE*NE_W] <= va_ne;
      fp_chain_reg[0+:FP_W]     <= fin_cfg_next;
    end
    if (phase[SLOTS]) begin
      ne_chain_reg[NNE*NE_W+:NNE*NE_W] <= ne_chain_reg[0+:NNE*NE_W];
      fp_chain_reg[FP_W+:FP_W]         <= fp_chain_reg[0+:FP_W];
    end
    if (phase[2*SLOTS]) begin
      fp_chain_reg[2*FP_W+:FP_W] <= fp_chain_reg[FP_W+:FP_W];
    end
    if (phase[T_CDF]) begin
      cdf_reg <= fp_chain_reg[2*FP_W+FP_CDF+:CDF_W];
    end
  end

  assign pp_ch     = ch_chain_reg[(CHAIN-1)*NCH*CH_W+:NCH*CH_W];
  assign pp_region = id_chain_reg[(CHAIN-1)*ID_W+:REGION_W];
  assign pp_tag    = id_chain_reg[(CHAIN-1)*ID_W+REGION_W+:`TQ_TAG_W];

  // ===========================================================================
  // Charged stream, three candidates per cycle
  // ===========================================================================
  reg     [   CH_LANES*CH_W-1:0] lane_rec;
  wire    [        CH_LANES-1:0] lane_ok;
  wire    [CH_LANES*EXP_Q_W-1:0] lane_exp;
  wire    [ CH_LANES*MANT_W-1:0] lane_mant;

  integer                        slot;
  integer                        lane;
  always @* begin
    lane_rec = {CH_LANES * CH_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      for (lane = 0; lane < CH_LANES; lane = lane + 1) begin
        if (slot * CH_LANES + lane < NCH && phase[T_STREAM+slot]) begin
          lane_rec[lane*CH_W+:CH_W] = lane_rec[lane*CH_W+:CH_W]
              | ch_chain_reg[(slot*CH_LANES+lane)*CH_W+:CH_W];
        end
      end
    end
  end

  genvar ch_lane;
  generate
    for (ch_lane = 0; ch_lane < CH_LANES; ch_lane = ch_lane + 1) begin : g_pre
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CH_W-1:0] rec = lane_rec[ch_lane*CH_W+:CH_W];
      /* verilator lint_on UNUSEDSIGNAL */

      // pT 0 gives no term
      assign lane_ok[ch_lane] = rec[`TQ_CH_VALID] & rec[`TQ_CH_VTX] & (|rec[`TQ_CH_PT]);

      tq_puppi_pre #(
          .EXP_W (EXP_Q_W),
          .MANT_W(MANT_W)
      ) u_pre (
          .clk   (clk),
          .ch_pt (rec[`TQ_CH_PT]),
          .exp_q (lane_exp[ch_lane*EXP_Q_W+:EXP_Q_W]),
          .mant_q(lane_mant[ch_lane*MANT_W+:MANT_W])
      );
    end
  endgenerate

  // ===========================================================================
  // Pair engines and accumulators
  // ===========================================================================
  wire [NNE*ACC_W-1:0] acc;

  genvar neutral;
  generate
    for (neutral = 0; neutral < NNE; neutral = neutral + 1) begin : g_neutral
      /* verilator lint_off UNUSEDSIGNAL */
      wire [          NE_W-1:0] ne_rec = ne_chain_reg[neutral*NE_W+:NE_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [CH_LANES*ACC_W-1:0] term;

      for (ch_lane = 0; ch_lane < CH_LANES; ch_lane = ch_lane + 1) begin : g_pair
        /* verilator lint_off UNUSEDSIGNAL */
        wire [CH_W-1:0] ch_rec = lane_rec[ch_lane*CH_W+:CH_W];
        /* verilator lint_on UNUSEDSIGNAL */

        tq_puppi_pair #(
            .EXP_Q_W(EXP_Q_W),
            .MANT_W (MANT_W)
        ) u_pair (
            .clk     (clk),
            .ne_eta  (ne_rec[`TQ_NE_ETA]),
            .ne_phi  (ne_rec[`TQ_NE_PHI]),
            .ne_valid(ne_rec[`TQ_NE_VALID]),
            .ch_eta  (ch_rec[`TQ_CH_ETA]),
            .ch_phi  (ch_rec[`TQ_CH_PHI]),
            .ch_ok   (lane_ok[ch_lane]),
            .rmin_sq (rmin_sq_reg),
            .rmax_sq (rmax_sq_reg),
            .exp_q   (lane_exp[ch_lane*EXP_Q_W+:EXP_Q_W]),
            .mant_q  (lane_mant[ch_lane*MANT_W+:MANT_W]),
            .term    (term[ch_lane*ACC_W+:ACC_W])
        );
      end

      tq_puppi_acc u_acc (
          .clk  (clk),
          .rst_n(rst_n),
          .term0(term[0+:ACC_W]),
          .term1(term[ACC_W+:ACC_W]),
          .term2(term[2*ACC_W+:ACC_W]),
          .load (phase[T_ACC]),
          .add  (|phase[T_ACC+SLOTS-1:T_ACC+1]),
          .acc  (acc[neutral*ACC_W+:ACC_W])
      );
    end
  endgenerate

  // ===========================================================================
  // Finishing, four neutrals per cycle
  // ===========================================================================
  reg  [NFIN*FIN_ENTRY_W-1:0] fin_reg;
  wire [  FIN_LANES*NE_W-1:0] fin_out;
  wire [          FP_CDF-1:0] fin_cfg = fp_chain_reg[2*FP_W+:FP_CDF];
  wire [        REGION_W-1:0] fin_region = id_chain_reg[2*ID_W+:REGION_W];
  wire                        fin_row = (fin_region >= `TQ_NREG / 2);

  // Finishing queue shift; a single lane group has nothing behind it
  wire [NFIN*FIN_ENTRY_W-1:0] fin_shift;
  generate
    if (FIN_GROUPS > 1) begin : g_fin_shift
      assign fin_shift = {
        {FIN_LANES * FIN_ENTRY_W{1'b0}}, fin_reg[NFIN*FIN_ENTRY_W-1:FIN_LANES*FIN_ENTRY_W]
      };
    end else begin : g_fin_single
      assign fin_shift = {NFIN * FIN_ENTRY_W{1'b0}};
    end
  endgenerate

  integer entry;
  always @(posedge clk) begin
    if (phase[T_FIN]) begin
      fin_reg <= {NFIN * FIN_ENTRY_W{1'b0}};
      for (entry = 0; entry < NNE; entry = entry + 1) begin
        fin_reg[entry*FIN_ENTRY_W+:FIN_ENTRY_W] <= {
          acc[entry*ACC_W+:ACC_W], ne_chain_reg[(NNE+entry)*NE_W+:NE_W]
        };
      end
    end else begin
      fin_reg <= fin_shift;
    end
  end

  genvar fin_lane;
  generate
    for (fin_lane = 0; fin_lane < FIN_LANES; fin_lane = fin_lane + 1) begin : g_fin
      wire [FIN_ENTRY_W-1:0] fin_entry = fin_reg[fin_lane*FIN_ENTRY_W+:FIN_ENTRY_W];

      tq_puppi_fin #(
          .IRMS_W(IRMS_W)
      ) u_fin (
          .clk    (clk),
          .acc    (fin_entry[NE_W+:ACC_W]),
          .rec    (fin_entry[0+:NE_W]),
          .row    (fin_row),
          .eta_fwd(fin_cfg[FP_ETA_FWD+:FWD_W]),
          .c_med  (fin_cfg[FP_C_MED+:`TQ_ALPHA_W]),
          .c_irms (fin_cfg[FP_C_IRMS+:IRMS_W]),
          .c_ptcut(fin_cfg[FP_C_PTCUT+:`TQ_PT_W]),
          .f_med  (fin_cfg[FP_F_MED+:`TQ_ALPHA_W]),
          .f_irms (fin_cfg[FP_F_IRMS+:IRMS_W]),
          .f_ptcut(fin_cfg[FP_F_PTCUT+:`TQ_PT_W]),
          .cdf    (cdf_reg),
          .rec_out(fin_out[fin_lane*NE_W+:NE_W])
      );
    end
  endgenerate

  // ===========================================================================
  // Output neutrals
  // ===========================================================================
  reg [NNE*NE_W-1:0] ne_out_reg;

  genvar group;
  generate
    for (group = 0; group < FIN_GROUPS; group = group + 1) begin : g_out
      for (fin_lane = 0; fin_lane < FIN_LANES; fin_lane = fin_lane + 1) begin : g_lane
        if (group * FIN_LANES + fin_lane < NNE) begin : g_entry
          always @(posedge clk) begin
            if (phase[T_WRITE+group]) begin
              ne_out_reg[(group*FIN_LANES+fin_lane)*NE_W+:NE_W] <= fin_out[fin_lane*NE_W+:NE_W];
            end
          end
        end
      end
    end
  endgenerate

  assign pp_ne = ne_out_reg;

endmodule
