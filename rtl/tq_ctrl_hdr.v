// =============================================================================
// tq_ctrl_hdr.v : per-event status ring and output header word
// =============================================================================
`include "tq_defs.vh"

// Only the low event bits of a tag index the ring.
module tq_ctrl_hdr #(
    parameter RING   = 4,
    parameter RING_W = 2,
    parameter WORD_W = 64
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   hdr_now,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `TQ_TAG_W-1:0] tag_now,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   `TQ_BX_W-1:0] bx_now,
    input  wire                   orbit_now,
    input  wire [`TQ_EVNUM_W-1:0] event_now,
    input  wire                   ing_evt_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `TQ_TAG_W-1:0] ing_evt_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   ing_evt_link_err,
    input  wire [ `TQ_DROP_W-1:0] ing_evt_drop_trk,
    input  wire [ `TQ_DROP_W-1:0] ing_evt_drop_had,
    input  wire [ `TQ_DROP_W-1:0] ing_evt_drop_em,
    input  wire [ `TQ_DROP_W-1:0] ing_evt_drop_mu,
    input  wire                   vtx_frz_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `TQ_TAG_W-1:0] vtx_frz_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   `TQ_Z0_W-1:0] vtx_frz_z0,
    input  wire                   vtx_frz_missing,
    input  wire                   fetch,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `TQ_TAG_W-1:0] fetch_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                   out_hdr_valid,
    output wire [     WORD_W-1:0] out_hdr_word
);

  // ===========================================================================
  // Event ring
  // ===========================================================================
  // Entry e holds the event whose number ends in e.  At most three events are
  // between their ing_hdr and their output header at any time.
  wire trunc = |{ing_evt_drop_trk, ing_evt_drop_had, ing_evt_drop_em, ing_evt_drop_mu};

  wire [RING*`TQ_BX_W-1:0] ring_bx;
  wire [RING-1:0] ring_orbit;
  wire [RING*`TQ_EVNUM_W-1:0] ring_event;
  wire [RING-1:0] ring_link_err;
  wire [RING-1:0] ring_trunc;
  wire [RING-1:0] ring_miss;
  wire [RING*`TQ_Z0_W-1:0] ring_z0;

  genvar e;
  generate
    for (e = 0; e < RING; e = e + 1) begin : g_entry
      reg  [   `TQ_BX_W-1:0] bx_reg;
      reg                    orbit_reg;
      reg  [`TQ_EVNUM_W-1:0] event_reg;
      reg                    link_err_reg;
      reg                    trunc_reg;
      reg                    miss_reg;
      reg  [   `TQ_Z0_W-1:0] z0_reg;

      wire                   open = hdr_now & (tag_now[RING_W-1:0] == e);
      wire                   ing = ing_evt_valid & (ing_evt_tag[RING_W-1:0] == e);
      wire                   frz = vtx_frz_valid & (vtx_frz_tag[RING_W-1:0] == e);

      // opening clears the flags, so an event never inherits its slot's past
      always @(posedge clk) begin
        if (open) begin
          bx_reg       <= bx_now;
          orbit_reg    <= orbit_now;
          event_reg    <= event_now;
          link_err_reg <= 1'b0;
          trunc_reg    <= 1'b0;
          miss_reg     <= 1'b0;
          z0_reg       <= {`TQ_Z0_W{1'b0}};
        end else begin
          if (ing) begin
            link_err_reg <= ing_evt_link_err;
            trunc_reg    <= trunc;
          end
          if (frz) begin
            miss_reg <= vtx_frz_missing;
            z0_reg   <= vtx_frz_z0;
          end
        end
      end

      assign ring_bx[e*`TQ_BX_W+:`TQ_BX_W]          = bx_reg;
      assign ring_orbit[e]                          = orbit_reg;
      assign ring_event[e*`TQ_EVNUM_W+:`TQ_EVNUM_W] = event_reg;
      assign ring_link_err[e]                       = link_err_reg;
      assign ring_trunc[e]                          = trunc_reg;
      assign ring_miss[e]                           = miss_reg;
      assign ring_z0[e*`TQ_Z0_W+:`TQ_Z0_W]          = z0_reg;
    end
  endgenerate

  // ===========================================================================
  // Header word
  // ===========================================================================
  wire [RING_W-1:0] slot = fetch_tag[RING_W-1:0];
  reg  [WORD_W-1:0] word_next;

  always @* begin
    word_next                    = {WORD_W{1'b0}};
    word_next[`TQ_OHDR_BX]       = ring_bx[slot*`TQ_BX_W+:`TQ_BX_W];
    word_next[`TQ_OHDR_ORBIT]    = ring_orbit[slot];
    word_next[`TQ_OHDR_VTX_MISS] = ring_miss[slot];
    word_next[`TQ_OHDR_IN_TRUNC] = ring_trunc[slot];
    word_next[`TQ_OHDR_LINK_ERR] = ring_link_err[slot];
    word_next[`TQ_OHDR_EPOCH]    = fetch_tag[`TQ_TAG_EPOCH];
    word_next[`TQ_OHDR_Z0]       = ring_z0[slot*`TQ_Z0_W+:`TQ_Z0_W];
    word_next[`TQ_OHDR_EVNUM]    = ring_event[slot*`TQ_EVNUM_W+:`TQ_EVNUM_W];
  end

  reg              valid_reg;
  reg [WORD_W-1:0] word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= fetch;
    end
  end

  always @(posedge clk) begin
    word_reg <= fetch ? word_next : {WORD_W{1'b0}};
  end

  assign out_hdr_valid = valid_reg & rst_n;
  assign out_hdr_word  = word_reg;

endmodule
