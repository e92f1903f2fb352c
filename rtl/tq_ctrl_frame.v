// =============================================================================
// tq_ctrl_frame.v : alignment, frame phase and event counters
// =============================================================================
`include "tq_defs.vh"

module tq_ctrl_frame #(
    parameter HIST    = 4,
    parameter PHASE_W = 6,
    parameter PORT_W  = 3
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [            PORT_W-1:0] ref_port,
    input  wire [         `TQ_NPORT-1:0] hdr_valid,
    input  wire [         `TQ_NPORT-1:0] hdr_orbit,
    input  wire [`TQ_NPORT*`TQ_BX_W-1:0] hdr_bx,
    input  wire                          commit,
    input  wire                          epoch,
    input  wire [   `TQ_ORBIT_LEN_W-1:0] orbit_len,
    output wire                          run,
    output wire                          hdr_now,
    output wire [         `TQ_TAG_W-1:0] tag_now,
    output wire [          `TQ_BX_W-1:0] bx_now,
    output wire                          orbit_now,
    output wire [       `TQ_EVNUM_W-1:0] event_now,
    output wire                          snapshot,
    output wire                          aligned,
    output wire [       `TQ_EVNUM_W-1:0] event_count,
    output wire [       `TQ_EVNUM_W-1:0] orbit_count,
    output wire [           PHASE_W-1:0] phase_next,
    output wire [    HIST*`TQ_TAG_W-1:0] hist_next,
    output wire [              HIST-1:0] hist_valid_next
);

  localparam [PHASE_W-1:0] LAST_PHASE = `TQ_FRAME - 1;
  localparam [PHASE_W-1:0] PHASE_ONE = 1;
  localparam POS_W = `TQ_ORBIT_LEN_W + 1;
  localparam [`TQ_BX_W-1:0] BX_STEP = `TQ_BX_STEP;

  reg                        aligned_reg;
  reg                        start_reg;
  reg  [        PHASE_W-1:0] phase_reg;
  reg  [`TQ_ORBIT_LEN_W-1:0] pos_reg;
  reg                        orbit_reg;
  reg  [       `TQ_BX_W-1:0] bx_reg;
  reg  [       `TQ_BX_W-1:0] orbit_bx_reg;
  reg  [    `TQ_EVNUM_W-1:0] event_reg;
  reg  [    `TQ_EVNUM_W-1:0] orbit_count_reg;
  reg  [ HIST*`TQ_TAG_W-1:0] hist_reg;
  reg  [           HIST-1:0] hist_valid_reg;

  // ===========================================================================
  // Alignment
  // ===========================================================================
  wire [       `TQ_BX_W-1:0] ref_bx = hdr_bx[ref_port*`TQ_BX_W+:`TQ_BX_W];
  wire                       align_now;

  assign align_now = rst_n & ~aligned_reg & hdr_valid[ref_port] & hdr_orbit[ref_port];

  // ===========================================================================
  // Event start
  // ===========================================================================
  // The aligning event is seen only on its own ing_hdr cycle, so its values
  // bypass the event registers.
  assign hdr_now   = align_now | (start_reg & rst_n);
  assign orbit_now = align_now | orbit_reg;
  assign snapshot  = hdr_now & orbit_now & commit;
  assign bx_now    = align_now ? ref_bx : bx_reg;
  assign event_now = align_now ? {`TQ_EVNUM_W{1'b0}} : event_reg;

  assign tag_now[`TQ_TAG_EPOCH] = epoch ^ snapshot;
  assign tag_now[`TQ_TAG_EV]    = event_now[`TQ_TAG_EV];

  // ===========================================================================
  // Next event
  // ===========================================================================
  wire             last = aligned_reg & (phase_reg == LAST_PHASE);
  wire [POS_W-1:0] pos_inc = {1'b0, pos_reg} + 1'b1;
  wire             wrap = pos_inc >= {1'b0, orbit_len};

  always @(posedge clk) begin
    if (!rst_n) begin
      aligned_reg     <= 1'b0;
      start_reg       <= 1'b0;
      pos_reg         <= {`TQ_ORBIT_LEN_W{1'b0}};
      orbit_reg       <= 1'b0;
      event_reg       <= {`TQ_EVNUM_W{1'b0}};
      orbit_count_reg <= {`TQ_EVNUM_W{1'b0}};
      phase_reg       <= {PHASE_W{1'b0}};
      hist_valid_reg  <= {HIST{1'b0}};
    end else begin
      aligned_reg    <= aligned_reg | align_now;
      start_reg      <= last;
      phase_reg      <= phase_next;
      hist_valid_reg <= hist_valid_next;
      if (align_now) begin
        pos_reg         <= {`TQ_ORBIT_LEN_W{1'b0}};
        orbit_reg       <= 1'b1;
        event_reg       <= {`TQ_EVNUM_W{1'b0}};
        orbit_count_reg <= {`TQ_EVNUM_W{1'b0}};
      end else if (last) begin
        pos_reg         <= wrap ? {`TQ_ORBIT_LEN_W{1'b0}} : pos_inc[`TQ_ORBIT_LEN_W-1:0];
        orbit_reg       <= wrap;
        event_reg       <= event_reg + 1'b1;
        orbit_count_reg <= orbit_count_reg + {{(`TQ_EVNUM_W - 1) {1'b0}}, wrap};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bx_reg       <= {`TQ_BX_W{1'b0}};
      orbit_bx_reg <= {`TQ_BX_W{1'b0}};
    end else begin
      if (align_now) begin
        bx_reg       <= ref_bx;
        orbit_bx_reg <= ref_bx;
      end else if (last) begin
        bx_reg <= wrap ? orbit_bx_reg : bx_reg + BX_STEP;
      end
    end
  end

  // tags are qualified by hist_valid_reg
  always @(posedge clk) begin
    hist_reg <= hist_next;
  end

  // ===========================================================================
  // Phase and event history
  // ===========================================================================
  assign phase_next      = align_now ? PHASE_ONE :
                           (phase_reg == LAST_PHASE) ? {PHASE_W{1'b0}} : phase_reg + 1'b1;
  assign hist_next = hdr_now ? {hist_reg[(HIST-1)*`TQ_TAG_W-1:0], tag_now} : hist_reg;
  assign hist_valid_next = ~rst_n ? {HIST{1'b0}} :
                           hdr_now ? {hist_valid_reg[HIST-2:0], 1'b1} : hist_valid_reg;

  assign run = (aligned_reg | align_now) & rst_n;
  assign aligned = aligned_reg;
  assign event_count = event_reg;
  assign orbit_count = orbit_count_reg;

endmodule
