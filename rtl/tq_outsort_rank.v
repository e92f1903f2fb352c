// =============================================================================
// tq_outsort_rank.v : pairwise candidate ranking and slot select
// =============================================================================
`include "tq_defs.vh"

module tq_outsort_rank #(
    parameter NCAND = 49,
    parameter NSLOT = 18,
    parameter NLANE = 3,
    parameter NREF = 7,
    parameter NSTEP_MIN = 1,
    parameter KEY_W = 14,
    parameter DATA_W = 35,
    parameter META_W = 4,
    parameter GROUP_W = $clog2((NSLOT + NLANE - 1) / NLANE + 1)
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire [          NCAND-1:0] elig_in,
    input  wire [    NCAND*KEY_W-1:0] key_in,
    input  wire [   NCAND*DATA_W-1:0] data_in,
    input  wire [         META_W-1:0] meta_in,
    input  wire [        GROUP_W-1:0] group,
    output wire                       done,
    output wire [          NCAND-1:0] elig_out,
    output wire [    NCAND*KEY_W-1:0] key_out,
    output wire [   NCAND*DATA_W-1:0] data_out,
    output wire [         META_W-1:0] meta_out,
    output wire [    NLANE*NCAND-1:0] lane_sel,
    output wire [          NLANE-1:0] lane_valid,
    output wire [$clog2(NCAND+1)-1:0] trunc
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // NSTEP_MIN keeps the full-size step count, and so the latency, when the
  // capacities are reduced
  localparam NSTEP_CAND = (NCAND + NREF - 1) / NREF;
  localparam NSTEP = (NSTEP_CAND > NSTEP_MIN) ? NSTEP_CAND : NSTEP_MIN;
  localparam NPAD = NSTEP * NREF;
  localparam STEP_W = (NSTEP > 1) ? $clog2(NSTEP) : 1;
  localparam IDX_W = $clog2(NPAD + 1);
  localparam RANK_W = $clog2(NCAND + 1);
  localparam POP_W = $clog2(NREF + 1);
  localparam integer LAST_STEP = NSTEP - 1;
  localparam [STEP_W-1:0] STEP_LAST = LAST_STEP[STEP_W-1:0];
  localparam [IDX_W-1:0] REF_COUNT = NREF[IDX_W-1:0];

  // A slot number reaches the last group's base plus the lanes, which can
  // exceed the rank range at reduced capacities. The spare top bit keeps the
  // zero extension of a rank legal at every size.
  localparam GROUP_SLOT_W = $clog2((1 << GROUP_W) * NLANE);
  localparam SEL_W = ((RANK_W > GROUP_SLOT_W) ? RANK_W : GROUP_SLOT_W) + 1;
  localparam [SEL_W-1:0] LANE_COUNT = NLANE[SEL_W-1:0];
  localparam [SEL_W-1:0] SLOT_COUNT = NSLOT[SEL_W-1:0];

  // ===========================================================================
  // Region under compare
  // ===========================================================================
  reg [       NCAND-1:0] elig_reg;
  reg [ NCAND*KEY_W-1:0] key_reg;
  reg [NCAND*DATA_W-1:0] data_reg;
  reg [      META_W-1:0] meta_reg;

  always @(posedge clk) begin
    if (start) begin
      elig_reg <= elig_in;
      key_reg  <= key_in;
      data_reg <= data_in;
      meta_reg <= meta_in;
    end
  end

  // ===========================================================================
  // Step sequence
  // ===========================================================================
  // A start while a compare is running abandons that region, because its keys
  // are overwritten.  The scheduler never does this.
  reg               cmp_active_reg;
  reg  [STEP_W-1:0] step_reg;
  reg               acc_active_reg;
  reg               acc_first_reg;
  reg               acc_last_reg;
  reg               done_reg;

  wire              step_first;
  wire              step_last;
  wire              acc_finish;

  assign step_first = (step_reg == {STEP_W{1'b0}});
  assign step_last  = (step_reg == STEP_LAST);
  assign acc_finish = acc_active_reg & acc_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_active_reg <= 1'b0;
      step_reg       <= {STEP_W{1'b0}};
      acc_active_reg <= 1'b0;
      acc_first_reg  <= 1'b0;
      acc_last_reg   <= 1'b0;
      done_reg       <= 1'b0;
    end else begin
      if (start) begin
        cmp_active_reg <= 1'b1;
        step_reg       <= {STEP_W{1'b0}};
      end else if (cmp_active_reg) begin
        cmp_active_reg <= ~step_last;
        step_reg       <= step_last ? {STEP_W{1'b0}} : step_reg + 1'b1;
      end
      acc_active_reg <= cmp_active_reg & ~start;
      acc_first_reg  <= step_first;
      acc_last_reg   <= step_last;
      done_reg       <= acc_finish;
    end
  end

  // ===========================================================================
  // Reference group of this step
  // ===========================================================================
  wire [NPAD*KEY_W-1:0] key_pad;
  wire [      NPAD-1:0] elig_pad;
  wire [NREF*KEY_W-1:0] ref_key;
  wire [      NREF-1:0] ref_elig;
  wire [NREF*IDX_W-1:0] ref_index;

  assign key_pad[NCAND*KEY_W-1:0] = key_reg;
  assign elig_pad[NCAND-1:0]      = elig_reg;

  generate
    if (NPAD > NCAND) begin : g_pad
      assign key_pad[NPAD*KEY_W-1:NCAND*KEY_W] = {(NPAD - NCAND) * KEY_W{1'b0}};
      assign elig_pad[NPAD-1:NCAND]            = {(NPAD - NCAND) {1'b0}};
    end
  endgenerate

  assign ref_key  = key_pad[step_reg*NREF*KEY_W+:NREF*KEY_W];
  assign ref_elig = elig_pad[step_reg*NREF+:NREF];

  genvar a;
  genvar j;
  wire [IDX_W-1:0] ref_base;

  assign ref_base = {{(IDX_W - STEP_W) {1'b0}}, step_reg} * REF_COUNT;

  generate
    for (j = 0; j < NREF; j = j + 1) begin : g_ref
      localparam [IDX_W-1:0] OFFSET = j[IDX_W-1:0];
      assign ref_index[j*IDX_W+:IDX_W] = ref_base + OFFSET;
    end
  endgenerate

  // ===========================================================================
  // Pairwise compares
  // ===========================================================================
  // Reference b beats candidate a on a higher key, or on an equal key with a
  // lower index.  The index order is folded in as a low key bit.
  wire [NCAND*NREF-1:0] beat;
  reg  [NCAND*NREF-1:0] beat_reg;

  generate
    for (a = 0; a < NCAND; a = a + 1) begin : g_cand
      for (j = 0; j < NREF; j = j + 1) begin : g_pair
        localparam [IDX_W-1:0] SELF = a[IDX_W-1:0];
        wire earlier;
        if (a == 0) begin : g_none
          assign earlier = 1'b0;
        end else begin : g_cmp
          assign earlier = (ref_index[j*IDX_W+:IDX_W] < SELF);
        end
        assign beat[a*NREF+j] = ref_elig[j] &
            ({ref_key[j*KEY_W+:KEY_W], earlier} > {key_reg[a*KEY_W+:KEY_W], 1'b0});
      end
    end
  endgenerate

  always @(posedge clk) begin
    beat_reg <= beat;
  end

  // ===========================================================================
  // Rank accumulate
  // ===========================================================================
  reg  [NCAND*RANK_W-1:0] acc_reg;
  reg  [NCAND*RANK_W-1:0] rank_reg;
  wire [NCAND*RANK_W-1:0] acc_sum;

  generate
    for (a = 0; a < NCAND; a = a + 1) begin : g_acc
      reg     [POP_W-1:0] pop;
      integer             k;
      always @(*) begin
        pop = {POP_W{1'b0}};
        for (k = 0; k < NREF; k = k + 1) begin
          pop = pop + {{(POP_W - 1) {1'b0}}, beat_reg[a*NREF+k]};
        end
      end
      assign acc_sum[a*RANK_W+:RANK_W] =
          (acc_first_reg ? {RANK_W{1'b0}} : acc_reg[a*RANK_W+:RANK_W]) +
          {{(RANK_W - POP_W) {1'b0}}, pop};
    end
  endgenerate

  // candidate count, one reference group a step
  reg     [ POP_W-1:0] ref_pop;
  reg     [RANK_W-1:0] count_reg;
  wire    [RANK_W-1:0] count_sum;
  reg     [  NREF-1:0] ref_elig_reg;
  integer              m;

  always @(posedge clk) begin
    ref_elig_reg <= ref_elig;
  end

  always @(*) begin
    ref_pop = {POP_W{1'b0}};
    for (m = 0; m < NREF; m = m + 1) begin
      ref_pop = ref_pop + {{(POP_W - 1) {1'b0}}, ref_elig_reg[m]};
    end
  end

  assign count_sum = (acc_first_reg ? {RANK_W{1'b0}} : count_reg) +
      {{(RANK_W - POP_W) {1'b0}}, ref_pop};

  always @(posedge clk) begin
    if (acc_active_reg) begin
      acc_reg   <= acc_sum;
      count_reg <= count_sum;
    end
  end

  // ===========================================================================
  // Ranked region out
  // ===========================================================================
  reg  [       NCAND-1:0] elig_out_reg;
  reg  [ NCAND*KEY_W-1:0] key_out_reg;
  reg  [NCAND*DATA_W-1:0] data_out_reg;
  reg  [      META_W-1:0] meta_out_reg;
  reg  [      RANK_W-1:0] trunc_reg;
  wire [       SEL_W-1:0] count_wide;
  // the excess never passes the candidate count, so its top bits stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       SEL_W-1:0] trunc_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  assign count_wide = {{(SEL_W - RANK_W) {1'b0}}, count_sum};
  assign trunc_wide = (count_wide > SLOT_COUNT) ? count_wide - SLOT_COUNT : {SEL_W{1'b0}};

  always @(posedge clk) begin
    if (acc_finish) begin
      rank_reg     <= acc_sum;
      elig_out_reg <= elig_reg;
      key_out_reg  <= key_reg;
      data_out_reg <= data_reg;
      meta_out_reg <= meta_reg;
      trunc_reg    <= trunc_wide[RANK_W-1:0];
    end
  end

  assign done     = done_reg;
  assign elig_out = elig_out_reg;
  assign key_out  = key_out_reg;
  assign data_out = data_out_reg;
  assign meta_out = meta_out_reg;
  assign trunc    = trunc_reg;

  // ===========================================================================
  // Slot select, one group of NLANE slots
  // ===========================================================================
  wire [SEL_W-1:0] group_base;

  assign group_base = {{(SEL_W - GROUP_W) {1'b0}}, group} * LANE_COUNT;

  genvar s;
  generate
    for (s = 0; s < NLANE; s = s + 1) begin : g_lane
      localparam [SEL_W-1:0] OFFSET = s[SEL_W-1:0];
      wire [SEL_W-1:0] slot;
      assign slot = group_base + OFFSET;
      for (a = 0; a < NCAND; a = a + 1) begin : g_hit
        wire [SEL_W-1:0] rank = {{(SEL_W - RANK_W) {1'b0}}, rank_reg[a*RANK_W+:RANK_W]};
        assign lane_sel[s*NCAND+a] = elig_out_reg[a] & (rank == slot);
      end
      assign lane_valid[s] = |lane_sel[s*NCAND+:NCAND];
    end
  endgenerate

endmodule
