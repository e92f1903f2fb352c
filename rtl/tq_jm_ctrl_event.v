// =============================================================================
// tq_jm_ctrl_event.v : header fields of the events in flight
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_ctrl_event #(
    parameter RING   = 4,
    parameter RING_W = 2
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    hdr,
    // the epoch and the ring index bits of the tag are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `TQJ_TAG_W-1:0] tag_now,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   `TQJ_BX_W-1:0] bx_now,
    input  wire                    orbit_now,
    input  wire [`TQJ_EVNUM_W-1:0] event_now,
    input  wire [`TQJ_NSTREAM-1:0] align_err_now,
    input  wire                    vtx_miss_now,
    input  wire                    in_trunc_now,
    input  wire                    link_err_now,
    input  wire [`TQJ_NSTREAM-1:0] proto_err,
    input  wire                    fetch,
    // only the ring index bits of the tag are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `TQJ_TAG_W-1:0] fetch_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`TQJ_HINFO_W-1:0] hinfo
);

  // ===========================================================================
  // Protocol error owner
  // ===========================================================================
  // Errors of beats 0 to 47 arrive on cycles 2 to 49 of the event, so they
  // belong to the newest event as it stood one cycle before.  Before the
  // first event they mark entry 0, which that event clears when it opens.
  reg [RING_W-1:0] owner_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      owner_reg <= {RING_W{1'b0}};
    end else if (hdr) begin
      owner_reg <= tag_now[RING_W-1:0];
    end
  end

  wire proto_hit = |proto_err;

  // ===========================================================================
  // Event ring
  // ===========================================================================
  // Entry e holds the event whose number ends in e.  An event is read on its
  // cycle 143, before event number + 3 opens on cycle 145, so entries are
  // never overwritten while in use.
  wire [RING*`TQJ_HINFO_W-1:0] ring;

  genvar e;
  generate
    for (e = 0; e < RING; e = e + 1) begin : g_entry
      reg  [   `TQJ_BX_W-1:0] bx_reg;
      reg                     orbit_reg;
      reg                     vtx_miss_reg;
      reg                     in_trunc_reg;
      reg                     link_err_reg;
      reg                     epoch_reg;
      reg                     proto_reg;
      reg                     align_reg;
      reg  [`TQJ_EVNUM_W-1:0] event_reg;

      wire                    open = hdr & (tag_now[RING_W-1:0] == e);
      wire                    mark = proto_hit & (owner_reg == e);

      // opening clears the protocol flag, so no event inherits its entry's past
      always @(posedge clk) begin
        if (open) begin
          bx_reg       <= bx_now;
          orbit_reg    <= orbit_now;
          vtx_miss_reg <= vtx_miss_now;
          in_trunc_reg <= in_trunc_now;
          link_err_reg <= link_err_now;
          epoch_reg    <= tag_now[`TQJ_TAG_EPOCH];
          proto_reg    <= 1'b0;
          align_reg    <= |align_err_now;
          event_reg    <= event_now;
        end else if (mark) begin
          proto_reg <= 1'b1;
        end
      end

      wire [`TQJ_HINFO_W-1:0] entry;

      assign entry[`TQJ_HINFO_BX]               = bx_reg;
      assign entry[`TQJ_HINFO_ORBIT]            = orbit_reg;
      assign entry[`TQJ_HINFO_VTX_MISS]         = vtx_miss_reg;
      assign entry[`TQJ_HINFO_IN_TRUNC]         = in_trunc_reg;
      assign entry[`TQJ_HINFO_LINK_ERR]         = link_err_reg;
      assign entry[`TQJ_HINFO_EPOCH]            = epoch_reg;
      assign entry[`TQJ_HINFO_PROTO]            = proto_reg;
      assign entry[`TQJ_HINFO_ALIGN]            = align_reg;
      assign entry[`TQJ_HINFO_EVNUM]            = event_reg;

      assign ring[e*`TQJ_HINFO_W+:`TQJ_HINFO_W] = entry;
    end
  endgenerate

  // ===========================================================================
  // Fetch for the output stage
  // ===========================================================================
  wire [      RING_W-1:0] slot = fetch_tag[RING_W-1:0];
  reg  [`TQJ_HINFO_W-1:0] hinfo_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hinfo_reg <= {`TQJ_HINFO_W{1'b0}};
    end else if (fetch) begin
      hinfo_reg <= ring[slot*`TQJ_HINFO_W+:`TQJ_HINFO_W];
    end
  end

  assign hinfo = hinfo_reg;

endmodule
