// =============================================================================
// tq_vtxassoc.v : vertex slots, frozen table and z0 window
// =============================================================================
`include "tq_defs.vh"

module tq_vtxassoc (
    input  wire                    clk,
    input  wire                    rst_n,
    // only the z0 fields of the banks and the BX and Z0 of the vertex word
    // are used, and tlast is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `TQ_CFG_W-1:0] cfg_bank0,
    input  wire [   `TQ_CFG_W-1:0] cfg_bank1,
    input  wire                    s_vtx_tvalid,
    input  wire [            63:0] s_vtx_tdata,
    input  wire                    s_vtx_tlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    vtx_open,
    // slot, table and bank selects use tag bits 0 and 8 only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `TQ_TAG_W-1:0] vtx_open_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    `TQ_BX_W-1:0] vtx_open_bx,
    input  wire                    vtx_freeze,
    input  wire [   `TQ_TAG_W-1:0] vtx_freeze_tag,
    input  wire                    vtx_start,
    input  wire [`TQ_REGION_W-1:0] vtx_region,
    input  wire [   `TQ_TAG_W-1:0] vtx_tag,
    input  wire                    vtx_rel,
    // the released region and event number are compared with the buffer by
    // the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`TQ_REGION_W-1:0] vtx_rel_region,
    input  wire [   `TQ_TAG_W-1:0] vtx_rel_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`TQ_CH_BUS_W-1:0] lk_ch,
    input  wire [`TQ_NE_BUS_W-1:0] lk_ne,
    output wire                    va_valid,
    output wire [`TQ_REGION_W-1:0] va_region,
    output wire [   `TQ_TAG_W-1:0] va_tag,
    output wire [   `TQ_TAG_W-1:0] va_vtx_tag,
    output wire [    `TQ_Z0_W-1:0] va_z0,
    output wire                    va_vtx_missing,
    output wire [`TQ_CH_BUS_W-1:0] va_ch,
    output wire [`TQ_NE_BUS_W-1:0] va_ne,
    output wire                    vtx_frz_valid,
    output wire [   `TQ_TAG_W-1:0] vtx_frz_tag,
    output wire [    `TQ_Z0_W-1:0] vtx_frz_z0,
    output wire                    vtx_frz_missing,
    output wire                    vtx_stat_late,
    output wire                    vtx_stat_unmatched,
    output wire                    vtx_stat_dup
);

  localparam NSLOT = 2;
  localparam AGE_W = $clog2(`TQ_T_VTX_LAST + 1);
  localparam [AGE_W-1:0] AGE_LAST = `TQ_T_VTX_LAST;
  localparam [AGE_W-1:0] AGE_SECOND = 1;

  // ===========================================================================
  // Vertex word register
  // ===========================================================================
  reg                word_valid_reg;
  reg [`TQ_BX_W-1:0] word_bx_reg;
  reg [`TQ_Z0_W-1:0] word_z0_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      word_valid_reg <= 1'b0;
    end else begin
      word_valid_reg <= s_vtx_tvalid;
    end
  end

  always @(posedge clk) begin
    word_bx_reg <= s_vtx_tdata[`TQ_VTX_BX];
    word_z0_reg <= s_vtx_tdata[`TQ_VTX_Z0];
  end

  // ===========================================================================
  // Pending slots
  // ===========================================================================
  // A slot that opens on this cycle is matched as already open and empty,
  // because the word registered on the open cycle is its port cycle 0.
  reg  [         NSLOT-1:0] slot_live_reg;
  reg  [         NSLOT-1:0] slot_open_reg;
  reg  [         NSLOT-1:0] slot_has_reg;
  reg  [   NSLOT*AGE_W-1:0] slot_age_reg;
  reg  [NSLOT*`TQ_BX_W-1:0] slot_bx_reg;
  reg  [NSLOT*`TQ_Z0_W-1:0] slot_z0_reg;

  wire [         NSLOT-1:0] opening;
  wire [         NSLOT-1:0] freezing;
  wire [         NSLOT-1:0] live;
  wire [         NSLOT-1:0] window;
  wire [         NSLOT-1:0] has;
  wire [         NSLOT-1:0] hit;
  wire [         NSLOT-1:0] hit_open;
  wire [         NSLOT-1:0] store;

  genvar i;
  generate
    for (i = 0; i < NSLOT; i = i + 1) begin : g_match
      wire [`TQ_BX_W-1:0] bx;
      assign opening[i]  = vtx_open & (vtx_open_tag[0] == i);
      assign freezing[i] = vtx_freeze & (vtx_freeze_tag[0] == i);
      assign live[i]     = opening[i] | slot_live_reg[i];
      assign window[i]   = opening[i] | slot_open_reg[i];
      assign has[i]      = ~opening[i] & slot_has_reg[i];
      assign bx          = opening[i] ? vtx_open_bx : slot_bx_reg[i*`TQ_BX_W+:`TQ_BX_W];
      assign hit[i]      = word_valid_reg & live[i] & (bx == word_bx_reg);
      assign hit_open[i] = hit[i] & window[i];
    end
  endgenerate

  // link ignored until the first open after reset
  reg active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
    end else if (vtx_open) begin
      active_reg <= 1'b1;
    end
  end

  // slot 0 wins if both match, which two live BX values never allow
  wire take_first;
  wire matched_has;
  wire accept_any;
  wire is_dup;
  wire is_late;
  wire is_unmatched;

  assign take_first   = hit_open[0];
  assign accept_any   = |hit_open;
  assign matched_has  = take_first ? has[0] : has[1];
  assign store[0]     = take_first & ~has[0];
  assign store[1]     = ~take_first & hit_open[1] & ~has[1];
  assign is_dup       = accept_any & matched_has;
  assign is_late      = ~accept_any & (|hit);
  assign is_unmatched = word_valid_reg & (active_reg | vtx_open) & ~(|hit);

  generate
    for (i = 0; i < NSLOT; i = i + 1) begin : g_slot
      wire [AGE_W-1:0] age;
      assign age = slot_age_reg[i*AGE_W+:AGE_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          slot_live_reg[i] <= 1'b0;
          slot_open_reg[i] <= 1'b0;
          slot_has_reg[i] <= 1'b0;
          slot_age_reg[i*AGE_W+:AGE_W] <= {AGE_W{1'b0}};
        end else if (opening[i]) begin
          slot_live_reg[i] <= 1'b1;
          slot_open_reg[i] <= 1'b1;
          slot_has_reg[i] <= store[i];
          slot_age_reg[i*AGE_W+:AGE_W] <= AGE_SECOND;
        end else begin
          if (store[i]) begin
            slot_has_reg[i] <= 1'b1;
          end
          if (freezing[i] || (slot_open_reg[i] && age == AGE_LAST)) begin
            slot_open_reg[i] <= 1'b0;
          end
          if (slot_open_reg[i]) begin
            slot_age_reg[i*AGE_W+:AGE_W] <= age + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (opening[i]) begin
          slot_bx_reg[i*`TQ_BX_W+:`TQ_BX_W] <= vtx_open_bx;
        end
        if (store[i]) begin
          slot_z0_reg[i*`TQ_Z0_W+:`TQ_Z0_W] <= word_z0_reg;
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Drop counts
  // ===========================================================================
  reg late_reg;
  reg unmatched_reg;
  reg dup_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      late_reg      <= 1'b0;
      unmatched_reg <= 1'b0;
      dup_reg       <= 1'b0;
    end else begin
      late_reg      <= is_late;
      unmatched_reg <= is_unmatched;
      dup_reg       <= is_dup;
    end
  end

  assign vtx_stat_late      = late_reg;
  assign vtx_stat_unmatched = unmatched_reg;
  assign vtx_stat_dup       = dup_reg;

  // ===========================================================================
  // Frozen table
  // ===========================================================================
  wire                       frz_index;
  wire                       frz_has;
  wire [       `TQ_Z0_W-1:0] frz_def;
  wire [       `TQ_Z0_W-1:0] frz_z0;

  reg  [          NSLOT-1:0] tab_valid_reg;
  reg  [NSLOT*`TQ_TAG_W-1:0] tab_tag_reg;
  reg  [ NSLOT*`TQ_Z0_W-1:0] tab_z0_reg;
  reg  [          NSLOT-1:0] tab_missing_reg;

  assign frz_index = vtx_freeze_tag[0];
  assign frz_has = slot_has_reg[frz_index];
  assign frz_def   = vtx_freeze_tag[`TQ_TAG_EPOCH] ? cfg_bank1[`TQ_CFG_Z0_DEF] :
      cfg_bank0[`TQ_CFG_Z0_DEF];
  assign frz_z0 = frz_has ? slot_z0_reg[frz_index*`TQ_Z0_W+:`TQ_Z0_W] : frz_def;

  generate
    for (i = 0; i < NSLOT; i = i + 1) begin : g_table
      always @(posedge clk) begin
        if (!rst_n) begin
          tab_valid_reg[i] <= 1'b0;
        end else if (freezing[i]) begin
          tab_valid_reg[i] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (freezing[i]) begin
          tab_tag_reg[i*`TQ_TAG_W+:`TQ_TAG_W] <= vtx_freeze_tag;
          tab_z0_reg[i*`TQ_Z0_W+:`TQ_Z0_W]    <= frz_z0;
          tab_missing_reg[i]                  <= ~frz_has;
        end
      end
    end
  endgenerate

  reg                 frz_valid_reg;
  reg [`TQ_TAG_W-1:0] frz_tag_reg;
  reg [ `TQ_Z0_W-1:0] frz_z0_reg;
  reg                 frz_missing_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frz_valid_reg <= 1'b0;
    end else begin
      frz_valid_reg <= vtx_freeze;
    end
  end

  always @(posedge clk) begin
    if (vtx_freeze) begin
      frz_tag_reg     <= vtx_freeze_tag;
      frz_z0_reg      <= frz_z0;
      frz_missing_reg <= ~frz_has;
    end
  end

  assign vtx_frz_valid   = frz_valid_reg;
  assign vtx_frz_tag     = frz_tag_reg;
  assign vtx_frz_z0      = frz_z0_reg;
  assign vtx_frz_missing = frz_missing_reg;

  // ===========================================================================
  // Region in
  // ===========================================================================
  // The records are read from tq_link on vtx_rel, not copied on vtx_start.
  // tq_link holds its output register for a whole region period, which
  // covers both strobes, and the bound checker asserts that it is unchanged.
  reg [`TQ_REGION_W-1:0] buf_region_reg;
  reg [   `TQ_TAG_W-1:0] buf_tag_reg;

  always @(posedge clk) begin
    if (vtx_start) begin
      buf_region_reg <= vtx_region;
      buf_tag_reg    <= vtx_tag;
    end
  end

  // ===========================================================================
  // Release and z0 window
  // ===========================================================================
  wire                    rel_index;
  wire                    rel_known;
  wire [    `TQ_Z0_W-1:0] rel_def;
  wire [    `TQ_Z0_W-1:0] rel_win;
  wire [    `TQ_Z0_W-1:0] rel_z0;
  wire                    rel_missing;
  wire [`TQ_CH_BUS_W-1:0] rel_ch;

  assign rel_index = vtx_rel_tag[0];
  assign rel_known = tab_valid_reg[rel_index];
  assign rel_def     = vtx_rel_tag[`TQ_TAG_EPOCH] ? cfg_bank1[`TQ_CFG_Z0_DEF] :
      cfg_bank0[`TQ_CFG_Z0_DEF];
  assign rel_win     = vtx_rel_tag[`TQ_TAG_EPOCH] ? cfg_bank1[`TQ_CFG_Z0_WIN] :
      cfg_bank0[`TQ_CFG_Z0_WIN];
  assign rel_z0 = rel_known ? tab_z0_reg[rel_index*`TQ_Z0_W+:`TQ_Z0_W] : rel_def;
  assign rel_missing = ~rel_known | tab_missing_reg[rel_index];

  generate
    for (i = 0; i < `TQ_NCH; i = i + 1) begin : g_window
      // the incoming vertex flag is replaced
      /* verilator lint_off UNUSEDSIGNAL */
      wire        [`TQ_CH_W-1:0] ch;
      /* verilator lint_on UNUSEDSIGNAL */
      wire        [`TQ_Z0_W-1:0] z0;
      wire signed [  `TQ_Z0_W:0] diff;
      wire        [  `TQ_Z0_W:0] distance;
      assign ch = lk_ch[i*`TQ_CH_W+:`TQ_CH_W];
      assign z0 = ch[`TQ_CH_Z0];
      assign diff = $signed({z0[`TQ_Z0_W-1], z0}) - $signed({rel_z0[`TQ_Z0_W-1], rel_z0});
      assign distance = diff[`TQ_Z0_W] ? -diff : diff;
      // the vertex flag is the top field of the record
      assign rel_ch[i*`TQ_CH_W+:`TQ_CH_W] = {
        ch[`TQ_CH_VALID] & (distance <= {1'b0, rel_win}), ch[`TQ_CH_VTX-1:0]
      };
    end
  endgenerate

  reg                    va_valid_reg;
  reg [`TQ_REGION_W-1:0] va_region_reg;
  reg [   `TQ_TAG_W-1:0] va_tag_reg;
  reg [   `TQ_TAG_W-1:0] va_vtx_tag_reg;
  reg [    `TQ_Z0_W-1:0] va_z0_reg;
  reg                    va_missing_reg;
  reg [`TQ_CH_BUS_W-1:0] va_ch_reg;
  reg [`TQ_NE_BUS_W-1:0] va_ne_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      va_valid_reg <= 1'b0;
    end else begin
      va_valid_reg <= vtx_rel;
    end
  end

  always @(posedge clk) begin
    if (vtx_rel) begin
      va_region_reg  <= buf_region_reg;
      va_tag_reg     <= buf_tag_reg;
      va_vtx_tag_reg <= tab_tag_reg[rel_index*`TQ_TAG_W+:`TQ_TAG_W];
      va_z0_reg      <= rel_z0;
      va_missing_reg <= rel_missing;
      va_ch_reg      <= rel_ch;
      va_ne_reg      <= lk_ne;
    end
  end

  assign va_valid       = va_valid_reg;
  assign va_region      = va_region_reg;
  assign va_tag         = va_tag_reg;
  assign va_vtx_tag     = va_vtx_tag_reg;
  assign va_z0          = va_z0_reg;
  assign va_vtx_missing = va_missing_reg;
  assign va_ch          = va_ch_reg;
  assign va_ne          = va_ne_reg;

endmodule
