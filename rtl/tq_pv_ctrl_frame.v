// =============================================================================
// tq_pv_ctrl_frame.v : alignment, frame cycle and event counters
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pv_ctrl_frame #(
    parameter HIST    = 2,
    parameter PHASE_W = 6
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [         `TQV_PORT_W-1:0] ref_port,
    input  wire [          `TQV_NLINK-1:0] hdr_valid,
    input  wire [          `TQV_NLINK-1:0] hdr_orbit,
    input  wire [`TQV_NLINK*`TQV_BX_W-1:0] hdr_bx,
    input  wire                            commit,
    input  wire                            epoch,
    input  wire [    `TQV_ORBIT_LEN_W-1:0] orbit_len,
    output wire                            frame_on,
    output wire [             PHASE_W-1:0] frame_cycle,
    output wire                            hdr_now,
    output wire [          `TQV_TAG_W-1:0] tag_now,
    output wire [           `TQV_BX_W-1:0] bx_now,
    output wire                            orbit_now,
    output wire                            snapshot,
    output wire                            aligned,
    output wire [        `TQV_EVNUM_W-1:0] event_count,
    output wire [        `TQV_EVNUM_W-1:0] orbit_count,
    output wire [             PHASE_W-1:0] phase_next,
    output wire [     HIST*`TQV_TAG_W-1:0] hist_next,
    output wire [                HIST-1:0] hist_valid_next
);

  localparam [PHASE_W-1:0] LAST_PHASE = `TQV_FRAME - 1;
  localparam [PHASE_W-1:0] PHASE_ONE = 1;
  localparam POS_W = `TQV_ORBIT_LEN_W + 1;
  localparam [`TQV_BX_W-1:0] BX_STEP = `TQV_BX_STEP;

  reg                            aligned_reg;
  reg                            start_reg;
  reg     [         PHASE_W-1:0] phase_reg;
  reg     [`TQV_ORBIT_LEN_W-1:0] pos_reg;
  reg                            orbit_reg;
  reg     [       `TQV_BX_W-1:0] bx_reg;
  reg     [       `TQV_BX_W-1:0] orbit_bx_reg;
  reg     [    `TQV_EVNUM_W-1:0] event_reg;
  reg     [    `TQV_EVNUM_W-1:0] orbit_count_reg;
  reg     [ HIST*`TQV_TAG_W-1:0] hist_reg;
  reg     [            HIST-1:0] hist_valid_reg;

  // ===========================================================================
  // Reference link
  // ===========================================================================
  reg                            ref_valid;
  reg                            ref_orbit;
  reg     [       `TQV_BX_W-1:0] ref_bx;
  integer                        k;

  // REF_PORT never holds 3, because such writes are refused
  always @* begin
    ref_valid = 1'b0;
    ref_orbit = 1'b0;
    ref_bx    = {`TQV_BX_W{1'b0}};
    for (k = 0; k < `TQV_NLINK; k = k + 1) begin
      if (ref_port == k[`TQV_PORT_W-1:0]) begin
        ref_valid = hdr_valid[k];
        ref_orbit = hdr_orbit[k];
        ref_bx    = hdr_bx[k*`TQV_BX_W+:`TQV_BX_W];
      end
    end
  end

  wire align_now = rst_n & ~aligned_reg & ref_valid & ref_orbit;

  // ===========================================================================
  // Event start
  // ===========================================================================
  // BX, position and orbit flag step on the last cycle of a frame, so they
  // hold the coming event on its cycle 1.  The event and orbit numbers step
  // on cycle 1 itself, so a reset on that cycle leaves the newest event as
  // it was.  The aligning event bypasses the registers.
  wire [`TQV_EVNUM_W-1:0] event_now;
  wire [`TQV_EVNUM_W-1:0] orbits_now;

  assign hdr_now = align_now | (start_reg & rst_n);
  assign orbit_now = align_now | orbit_reg;
  assign bx_now = align_now ? ref_bx : bx_reg;
  assign snapshot = hdr_now & orbit_now & commit;
  assign event_now = align_now ? {`TQV_EVNUM_W{1'b0}} : event_reg + 1'b1;
  assign orbits_now = align_now ? {`TQV_EVNUM_W{1'b0}} :
                      orbit_count_reg + {{(`TQV_EVNUM_W - 1) {1'b0}}, orbit_reg};

  assign tag_now[`TQV_TAG_EV] = event_now[`TQV_TAG_EV];
  assign tag_now[`TQV_TAG_EPOCH] = epoch ^ snapshot;
  assign tag_now[`TQV_TAG_BX] = bx_now;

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
      phase_reg       <= {PHASE_W{1'b0}};
      pos_reg         <= {`TQV_ORBIT_LEN_W{1'b0}};
      orbit_reg       <= 1'b0;
      event_reg       <= {`TQV_EVNUM_W{1'b0}};
      orbit_count_reg <= {`TQV_EVNUM_W{1'b0}};
      hist_valid_reg  <= {HIST{1'b0}};
    end else begin
      aligned_reg    <= aligned_reg | align_now;
      start_reg      <= last;
      phase_reg      <= phase_next;
      hist_valid_reg <= hist_valid_next;
      if (align_now) begin
        pos_reg   <= {`TQV_ORBIT_LEN_W{1'b0}};
        orbit_reg <= 1'b1;
      end else if (last) begin
        pos_reg   <= wrap ? {`TQV_ORBIT_LEN_W{1'b0}} : pos_inc[`TQV_ORBIT_LEN_W-1:0];
        orbit_reg <= wrap;
      end
      if (hdr_now) begin
        event_reg       <= event_now;
        orbit_count_reg <= orbits_now;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bx_reg       <= {`TQV_BX_W{1'b0}};
      orbit_bx_reg <= {`TQV_BX_W{1'b0}};
    end else if (align_now) begin
      bx_reg       <= ref_bx;
      orbit_bx_reg <= ref_bx;
    end else if (last) begin
      bx_reg <= wrap ? orbit_bx_reg : bx_reg + BX_STEP;
    end
  end

  // entries are qualified by hist_valid_reg
  always @(posedge clk) begin
    hist_reg <= hist_next;
  end

  // ===========================================================================
  // Frame cycle and event history
  // ===========================================================================
  // The frame cycle rests at 0 while unaligned, so the aligning cycle shows
  // port cycle 0 straight from the register.
  assign phase_next = align_now ? PHASE_ONE :
                      ~aligned_reg | (phase_reg == LAST_PHASE) ? {PHASE_W{1'b0}} :
                      phase_reg + 1'b1;
  assign hist_next = hdr_now ? {hist_reg[(HIST-1)*`TQV_TAG_W-1:0], tag_now} : hist_reg;
  assign hist_valid_next = ~rst_n ? {HIST{1'b0}} :
                           hdr_now ? {hist_valid_reg[HIST-2:0], 1'b1} : hist_valid_reg;

  assign frame_on = (aligned_reg | align_now) & rst_n;
  assign frame_cycle = phase_reg;
  assign aligned = aligned_reg | align_now;
  assign event_count = hdr_now ? event_now : event_reg;
  assign orbit_count = hdr_now ? orbits_now : orbit_count_reg;

endmodule
