// =============================================================================
// tq_link.v : track, calorimeter and muon linking for one region
// =============================================================================
`include "tq_defs.vh"

module tq_link (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [    `TQ_CFG_W-1:0] cfg_bank0,
    input  wire [    `TQ_CFG_W-1:0] cfg_bank1,
    input  wire                     link_start,
    input  wire [ `TQ_REGION_W-1:0] link_region,
    input  wire [    `TQ_TAG_W-1:0] link_tag,
    input  wire [`TQ_TRK_BUS_W-1:0] rb_trk,
    input  wire [     `TQ_NTRK-1:0] rb_trk_valid,
    input  wire [`TQ_HAD_BUS_W-1:0] rb_had,
    input  wire [     `TQ_NHAD-1:0] rb_had_valid,
    input  wire [ `TQ_EM_BUS_W-1:0] rb_em,
    input  wire [      `TQ_NEM-1:0] rb_em_valid,
    input  wire [ `TQ_MU_BUS_W-1:0] rb_mu,
    input  wire [      `TQ_NMU-1:0] rb_mu_valid,
    output wire                     lk_valid,
    output wire [ `TQ_REGION_W-1:0] lk_region,
    output wire [    `TQ_TAG_W-1:0] lk_tag,
    output wire [ `TQ_CH_BUS_W-1:0] lk_ch,
    output wire [ `TQ_NE_BUS_W-1:0] lk_ne
);

  localparam CL_IDX_W = 4;
  localparam PAIR_W = CL_IDX_W - 1;
  localparam RES_IDX_W = 4;
  localparam [RES_IDX_W-1:0] RES_IDX_MAX = {RES_IDX_W{1'b1}};
  localparam RES_W = `TQ_RES_N * `TQ_RES_EW;
  localparam SQ_W = `TQ_DR2_W - 1;
  localparam LATENCY = `TQ_T_VTX_IN - `TQ_T_LINK_IN;

  // Cycle, counted from link_start, at whose end each stage loads. A stage
  // holds its region for 8 cycles, so every consumer samples it inside that
  // window. The sum slots read the bank of the epoch kept at T_CFG on cycles
  // 15 to 22.
  localparam T_COPY = 8;
  localparam T_LINK = 11;
  localparam T_CFG = 14;
  localparam T_HOLD = 16;
  localparam T_OUT = 24;

  // ===========================================================================
  // Region timing
  // ===========================================================================
  reg [LATENCY-1:0] age_reg;
  reg [ PAIR_W-1:0] pair_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      age_reg  <= {LATENCY{1'b0}};
      pair_reg <= {PAIR_W{1'b0}};
    end else begin
      age_reg  <= {age_reg[LATENCY-2:0], link_start};
      pair_reg <= link_start ? {PAIR_W{1'b0}} : pair_reg + 1'b1;
    end
  end

  wire stream_active = |age_reg[`TQ_REGION_CYC-1:0];
  wire copy_load = age_reg[T_COPY-1];
  wire link_load = age_reg[T_LINK-1];
  wire cfg_load = age_reg[T_CFG-1];
  wire hold_load = age_reg[T_HOLD-1];
  wire out_load = age_reg[T_OUT-1];

  assign lk_valid = age_reg[LATENCY-1];

  // ===========================================================================
  // Capture
  // ===========================================================================
  // only the link fields of the bank are read here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    `TQ_CFG_W-1:0] cfg = link_tag[`TQ_TAG_EPOCH] ? cfg_bank1 : cfg_bank0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   `TQ_CONE_W-1:0] r_had = cfg[`TQ_CFG_R_HAD];
  wire [   `TQ_CONE_W-1:0] r_em = cfg[`TQ_CFG_R_EM];
  wire [   `TQ_CONE_W-1:0] r_mu = cfg[`TQ_CFG_R_MU];

  reg  [`TQ_TRK_BUS_W-1:0] cap_trk_reg;
  reg  [     `TQ_NTRK-1:0] cap_trk_valid_reg;
  reg  [`TQ_HAD_BUS_W-1:0] cap_had_reg;
  reg  [     `TQ_NHAD-1:0] cap_had_valid_reg;
  reg  [ `TQ_EM_BUS_W-1:0] cap_em_reg;
  reg  [      `TQ_NEM-1:0] cap_em_valid_reg;
  reg  [ `TQ_MU_BUS_W-1:0] cap_mu_reg;
  reg  [      `TQ_NMU-1:0] cap_mu_valid_reg;
  reg  [         SQ_W-1:0] cap_had_cone_reg;
  reg  [         SQ_W-1:0] cap_em_cone_reg;
  reg  [         SQ_W-1:0] cap_mu_cone_reg;
  reg  [ `TQ_REGION_W-1:0] cap_region_reg;
  reg  [    `TQ_TAG_W-1:0] cap_tag_reg;

  always @(posedge clk) begin
    if (link_start) begin
      cap_trk_reg       <= rb_trk;
      cap_trk_valid_reg <= rb_trk_valid;
      cap_had_reg       <= rb_had;
      cap_had_valid_reg <= rb_had_valid;
      cap_em_reg        <= rb_em;
      cap_em_valid_reg  <= rb_em_valid;
      cap_mu_reg        <= rb_mu;
      cap_mu_valid_reg  <= rb_mu_valid;
      cap_had_cone_reg  <= r_had * r_had;
      cap_em_cone_reg   <= r_em * r_em;
      cap_mu_cone_reg   <= r_mu * r_mu;
      cap_region_reg    <= link_region;
      cap_tag_reg       <= link_tag;
    end
  end

  // ===========================================================================
  // Matching
  // ===========================================================================
  wire [         `TQ_NTRK-1:0] had_link_valid;
  wire [`TQ_NTRK*CL_IDX_W-1:0] had_link_idx;
  wire [         `TQ_NTRK-1:0] em_link_valid;
  wire [`TQ_NTRK*CL_IDX_W-1:0] em_link_idx;
  wire [         `TQ_NTRK-1:0] muon_trk;

  tq_link_match #(
      .NCL     (`TQ_NHAD),
      .CL_IDX_W(CL_IDX_W)
  ) u_had_match (
      .clk          (clk),
      .rst_n        (rst_n),
      .trk          (cap_trk_reg),
      .trk_valid    (cap_trk_valid_reg),
      .cl           (cap_had_reg),
      .cl_valid     (cap_had_valid_reg),
      .cone_sq      (cap_had_cone_reg),
      .stream_active(stream_active),
      .pair_index   (pair_reg),
      .best_valid   (had_link_valid),
      .best_idx     (had_link_idx)
  );

  tq_link_match #(
      .NCL     (`TQ_NEM),
      .CL_IDX_W(CL_IDX_W)
  ) u_em_match (
      .clk          (clk),
      .rst_n        (rst_n),
      .trk          (cap_trk_reg),
      .trk_valid    (cap_trk_valid_reg),
      .cl           (cap_em_reg),
      .cl_valid     (cap_em_valid_reg),
      .cone_sq      (cap_em_cone_reg),
      .stream_active(stream_active),
      .pair_index   (pair_reg),
      .best_valid   (em_link_valid),
      .best_idx     (em_link_idx)
  );

  tq_link_muon u_muon (
      .clk         (clk),
      .trk         (cap_trk_reg),
      .trk_valid   (cap_trk_valid_reg),
      .mu          (cap_mu_reg),
      .mu_valid    (cap_mu_valid_reg),
      .cone_sq     (cap_mu_cone_reg),
      .muon_trk_reg(muon_trk)
  );

  // ===========================================================================
  // Region copy for resolution
  // ===========================================================================
  reg  [      `TQ_TRK_BUS_W-1:0] copy_trk_reg;
  reg  [           `TQ_NTRK-1:0] copy_trk_valid_reg;
  reg  [      `TQ_HAD_BUS_W-1:0] copy_had_reg;
  reg  [           `TQ_NHAD-1:0] copy_had_valid_reg;
  reg  [       `TQ_EM_BUS_W-1:0] copy_em_reg;
  reg  [            `TQ_NEM-1:0] copy_em_valid_reg;
  reg  [`TQ_NTRK*`TQ_RES_EW-1:0] copy_trk_res_reg;
  reg  [       `TQ_REGION_W-1:0] copy_region_reg;
  reg  [          `TQ_TAG_W-1:0] copy_tag_reg;

  // The resolution LUT is read from the bank of the region's epoch, which
  // tq_ctrl holds unchanged while the region is in flight, so it is not
  // copied with the region.
  wire [              RES_W-1:0] cap_res;
  wire [`TQ_NTRK*`TQ_RES_EW-1:0] trk_res;

  assign cap_res = cap_tag_reg[`TQ_TAG_EPOCH] ? cfg_bank1[`TQ_CFG_RES_HI:`TQ_CFG_RES_LO] :
      cfg_bank0[`TQ_CFG_RES_HI:`TQ_CFG_RES_LO];

  genvar t;
  genvar c;
  generate
    for (t = 0; t < `TQ_NTRK; t = t + 1) begin : g_res
      // only some fields of the record are read here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`TQ_TRK_W-1:0] rec = cap_trk_reg[t*`TQ_TRK_W+:`TQ_TRK_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ `TQ_PT_W-1:0] scaled = rec[`TQ_TRK_PT] >> `TQ_RES_IDX_SHIFT;
      wire                 scaled_over = |scaled[`TQ_PT_W-1:RES_IDX_W];
      wire [RES_IDX_W-1:0] idx = scaled_over ? RES_IDX_MAX : scaled[RES_IDX_W-1:0];
      assign trk_res[t*`TQ_RES_EW+:`TQ_RES_EW] = cap_res[idx*`TQ_RES_EW+:`TQ_RES_EW];
    end
  endgenerate

  always @(posedge clk) begin
    if (copy_load) begin
      copy_trk_reg       <= cap_trk_reg;
      copy_trk_valid_reg <= cap_trk_valid_reg;
      copy_had_reg       <= cap_had_reg;
      copy_had_valid_reg <= cap_had_valid_reg;
      copy_em_reg        <= cap_em_reg;
      copy_em_valid_reg  <= cap_em_valid_reg;
      copy_trk_res_reg   <= trk_res;
      copy_region_reg    <= cap_region_reg;
      copy_tag_reg       <= cap_tag_reg;
    end
  end

  // ===========================================================================
  // Electrons and residuals
  // ===========================================================================
  wire [         `TQ_NTRK-1:0] first_trk;
  wire [`TQ_NTRK*`TQ_PT_W-1:0] em_link_pt;
  wire [         `TQ_NTRK-1:0] elec_trk;
  wire [         `TQ_NTRK-1:0] muon_id;
  wire [         `TQ_NTRK-1:0] elec_id;
  wire [          `TQ_NNE-1:0] ne_valid;
  wire [ `TQ_NNE*`TQ_PT_W-1:0] ne_pt;

  tq_link_elec #(
      .CL_IDX_W(CL_IDX_W)
  ) u_elec (
      .clk          (clk),
      .em_link_valid(em_link_valid),
      .em_link_idx  (em_link_idx),
      .muon_trk     (muon_trk),
      .trk          (copy_trk_reg),
      .em           (copy_em_reg),
      .trk_res      (copy_trk_res_reg),
      .first_reg    (first_trk),
      .em_pt_reg    (em_link_pt),
      .elec_reg     (elec_trk)
  );

  // The undefined module below stops the build above 12 EM clusters. The sums
  // load the electron flags before the match stream ends and hold the EM
  // threshold for slots 0 to 5 only, so they need EM clusters in pairs 0 to 5.
  localparam NEM_MAX = 12;

  generate
    if (`TQ_NEM > NEM_MAX) begin : g_nem_limit
      tq_link_nem_above_12_unsupported u_nem_limit ();
    end
  endgenerate

  // residual test configuration
  reg                 sum_epoch_reg;
  wire [   RES_W-1:0] sum_res;
  wire [`TQ_PT_W-1:0] sum_em_thr;

  always @(posedge clk) begin
    if (cfg_load) begin
      sum_epoch_reg <= copy_tag_reg[`TQ_TAG_EPOCH];
    end
  end

  assign sum_res = sum_epoch_reg ? cfg_bank1[`TQ_CFG_RES_HI:`TQ_CFG_RES_LO] :
      cfg_bank0[`TQ_CFG_RES_HI:`TQ_CFG_RES_LO];
  assign sum_em_thr = sum_epoch_reg ? cfg_bank1[`TQ_CFG_EM_THR] : cfg_bank0[`TQ_CFG_EM_THR];

  tq_link_sum #(
      .CL_IDX_W(CL_IDX_W)
  ) u_sum (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_load     (link_load),
      .muon_trk      (muon_trk),
      .first         (first_trk),
      .elec          (elec_trk),
      .em_link_valid (em_link_valid),
      .em_link_idx   (em_link_idx),
      .had_link_valid(had_link_valid),
      .had_link_idx  (had_link_idx),
      .em_link_pt    (em_link_pt),
      .trk           (copy_trk_reg),
      .had           (copy_had_reg),
      .had_valid     (copy_had_valid_reg),
      .em            (copy_em_reg),
      .em_valid      (copy_em_valid_reg),
      .res_lut       (sum_res),
      .em_thr        (sum_em_thr),
      .muon_reg      (muon_id),
      .elec_out_reg  (elec_id),
      .ne_valid_reg  (ne_valid),
      .ne_pt_reg     (ne_pt)
  );

  // ===========================================================================
  // Hold until output
  // ===========================================================================
  reg [`TQ_TRK_BUS_W-1:0] hold_trk_reg;
  reg [     `TQ_NTRK-1:0] hold_trk_valid_reg;
  reg [     `TQ_NTRK-1:0] hold_muon_reg;
  reg [     `TQ_NTRK-1:0] hold_elec_reg;
  reg [`TQ_HAD_BUS_W-1:0] hold_had_reg;
  reg [ `TQ_EM_BUS_W-1:0] hold_em_reg;
  reg [ `TQ_REGION_W-1:0] hold_region_reg;
  reg [    `TQ_TAG_W-1:0] hold_tag_reg;

  always @(posedge clk) begin
    if (hold_load) begin
      hold_trk_reg       <= copy_trk_reg;
      hold_trk_valid_reg <= copy_trk_valid_reg;
      hold_muon_reg      <= muon_id;
      hold_elec_reg      <= elec_id;
      hold_had_reg       <= copy_had_reg;
      hold_em_reg        <= copy_em_reg;
      hold_region_reg    <= copy_region_reg;
      hold_tag_reg       <= copy_tag_reg;
    end
  end

  // ===========================================================================
  // Output records
  // ===========================================================================
  reg [`TQ_CH_BUS_W-1:0] ch_next;
  reg [`TQ_NE_BUS_W-1:0] ne_next;

  generate
    for (t = 0; t < `TQ_NTRK; t = t + 1) begin : g_ch
      wire [`TQ_TRK_W-1:0] rec = hold_trk_reg[t*`TQ_TRK_W+:`TQ_TRK_W];
      wire [  `TQ_ID_W-1:0] id = hold_muon_reg[t] ? `TQ_ID_MUON :
                                 hold_elec_reg[t] ? `TQ_ID_ELECTRON : `TQ_ID_CH_HAD;
      reg [`TQ_CH_W-1:0] ch;

      always @(*) begin
        ch = {`TQ_CH_W{1'b0}};
        if (hold_trk_valid_reg[t]) begin
          ch[`TQ_CH_PT]    = rec[`TQ_TRK_PT];
          ch[`TQ_CH_ETA]   = rec[`TQ_TRK_ETA];
          ch[`TQ_CH_PHI]   = rec[`TQ_TRK_PHI];
          ch[`TQ_CH_Z0]    = rec[`TQ_TRK_Z0];
          ch[`TQ_CH_CORE]  = rec[`TQ_TRK_CORE];
          ch[`TQ_CH_ID]    = id;
          ch[`TQ_CH_VALID] = 1'b1;
        end
      end

      always @(*) begin
        ch_next[t*`TQ_CH_W+:`TQ_CH_W] = ch;
      end
    end

    for (c = 0; c < `TQ_NNE; c = c + 1) begin : g_ne
      // only some fields of the record are read here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`TQ_CL_W-1:0] rec;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [`TQ_ID_W-1:0] id;
      reg  [`TQ_NE_W-1:0] ne;

      if (c < `TQ_NHAD) begin : g_had
        assign rec = hold_had_reg[c*`TQ_CL_W+:`TQ_CL_W];
        assign id  = `TQ_ID_NE_HAD;
      end else begin : g_em
        assign rec = hold_em_reg[(c-`TQ_NHAD)*`TQ_CL_W+:`TQ_CL_W];
        assign id  = `TQ_ID_PHOTON;
      end

      always @(*) begin
        ne = {`TQ_NE_W{1'b0}};
        if (ne_valid[c]) begin
          ne[`TQ_NE_PT]    = ne_pt[c*`TQ_PT_W+:`TQ_PT_W];
          ne[`TQ_NE_ETA]   = rec[`TQ_CL_ETA];
          ne[`TQ_NE_PHI]   = rec[`TQ_CL_PHI];
          ne[`TQ_NE_CORE]  = rec[`TQ_CL_CORE];
          ne[`TQ_NE_ID]    = id;
          ne[`TQ_NE_VALID] = 1'b1;
        end
      end

      always @(*) begin
        ne_next[c*`TQ_NE_W+:`TQ_NE_W] = ne;
      end
    end
  endgenerate

  reg [`TQ_REGION_W-1:0] lk_region_reg;
  reg [   `TQ_TAG_W-1:0] lk_tag_reg;
  reg [`TQ_CH_BUS_W-1:0] lk_ch_reg;
  reg [`TQ_NE_BUS_W-1:0] lk_ne_reg;

  always @(posedge clk) begin
    if (out_load) begin
      lk_region_reg <= hold_region_reg;
      lk_tag_reg    <= hold_tag_reg;
      lk_ch_reg     <= ch_next;
      lk_ne_reg     <= ne_next;
    end
  end

  assign lk_region = lk_region_reg;
  assign lk_tag    = lk_tag_reg;
  assign lk_ch     = lk_ch_reg;
  assign lk_ne     = lk_ne_reg;

endmodule
