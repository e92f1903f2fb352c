// =============================================================================
// tq_jm_ctrl_frame.v : alignment, frame beat, event counters and header check
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_ctrl_frame #(
    parameter BEAT_W = 6,
    parameter WORD_W = 64
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire [       `TQJ_NSTREAM-1:0] hdr_seen,
    input  wire [`TQJ_NSTREAM*WORD_W-1:0] hdr_word,
    input  wire                           commit,
    input  wire                           epoch,
    input  wire [   `TQJ_ORBIT_LEN_W-1:0] orbit_len,
    output wire                           active,
    output wire [             BEAT_W-1:0] beat,
    output wire [             BEAT_W-1:0] beat_next,
    output wire                           hdr,
    output wire                           snapshot,
    output wire                           aligned,
    output wire [         `TQJ_TAG_W-1:0] tag_now,
    output wire [          `TQJ_BX_W-1:0] bx_now,
    output wire                           orbit_now,
    output wire [       `TQJ_EVNUM_W-1:0] event_now,
    output wire [       `TQJ_NSTREAM-1:0] align_err_now,
    output wire                           vtx_miss_now,
    output wire                           in_trunc_now,
    output wire                           link_err_now,
    output wire [       `TQJ_EVNUM_W-1:0] orbit_count,
    output wire [       `TQJ_NSTREAM-1:0] align_err
);

  localparam [BEAT_W-1:0] LAST_BEAT = `TQJ_FRAME - 1;
  localparam [BEAT_W-1:0] FIRST_BEAT = 1;
  localparam [`TQJ_BX_W-1:0] BX_STEP = `TQJ_BX_STEP;
  localparam POS_W = `TQJ_ORBIT_LEN_W;

  reg                     aligned_reg;
  reg  [      BEAT_W-1:0] beat_reg;
  reg  [       POS_W-1:0] pos_reg;
  reg  [   `TQJ_BX_W-1:0] bx_reg;
  reg  [   `TQJ_BX_W-1:0] orbit_bx_reg;
  reg  [`TQJ_EVNUM_W-1:0] event_reg;
  reg  [`TQJ_EVNUM_W-1:0] orbit_count_reg;
  reg  [`TQJ_NSTREAM-1:0] align_err_reg;

  // ===========================================================================
  // Alignment
  // ===========================================================================
  wire [      WORD_W-1:0] ref_word = hdr_word[0+:WORD_W];
  wire                    align_now;

  assign align_now = rst_n & ~aligned_reg & hdr_seen[0] & ref_word[`TQJ_IHDR_ORBIT];

  // ===========================================================================
  // Event start
  // ===========================================================================
  // The counter registers hold the newest event.  The next event's values
  // are formed on its own header cycle, and the aligning event takes its BX
  // from the s_pf0 header.
  wire                    next_hdr = aligned_reg & rst_n & (beat_reg == {BEAT_W{1'b0}});
  wire [       POS_W-1:0] pos_inc = pos_reg + 1'b1;
  wire                    wrap = pos_inc >= orbit_len;

  reg  [       POS_W-1:0] pos_now;
  reg  [   `TQJ_BX_W-1:0] bx_start;
  reg  [`TQJ_EVNUM_W-1:0] event_start;
  reg  [`TQJ_EVNUM_W-1:0] orbit_start;

  always @* begin
    if (align_now) begin
      pos_now     = {POS_W{1'b0}};
      bx_start    = ref_word[`TQJ_IHDR_BX];
      event_start = {`TQJ_EVNUM_W{1'b0}};
      orbit_start = {`TQJ_EVNUM_W{1'b0}};
    end else begin
      pos_now     = wrap ? {POS_W{1'b0}} : pos_inc;
      bx_start    = wrap ? orbit_bx_reg : bx_reg + BX_STEP;
      event_start = event_reg + 1'b1;
      orbit_start = orbit_count_reg + {{(`TQJ_EVNUM_W - 1) {1'b0}}, wrap};
    end
  end

  assign hdr                     = align_now | next_hdr;
  assign orbit_now               = pos_now == {POS_W{1'b0}};
  assign bx_now                  = bx_start;
  assign event_now               = hdr ? event_start : event_reg;
  assign snapshot                = hdr & orbit_now & commit;

  assign tag_now[`TQJ_TAG_EPOCH] = epoch ^ snapshot;
  assign tag_now[`TQJ_TAG_EV]    = event_start[`TQJ_TAG_EV];

  // ===========================================================================
  // Header check
  // ===========================================================================
  reg     [`TQJ_NSTREAM-1:0] bad;
  reg     [`TQJ_NSTREAM-1:0] vtx_miss;
  reg     [`TQJ_NSTREAM-1:0] in_trunc;
  reg     [`TQJ_NSTREAM-1:0] link_err;
  reg     [      WORD_W-1:0] word;
  integer                    s;

  always @* begin
    for (s = 0; s < `TQJ_NSTREAM; s = s + 1) begin
      word = hdr_word[s*WORD_W+:WORD_W];
      bad[s] = ~hdr_seen[s] |
               (word[`TQJ_IHDR_BX] != bx_now) |
               (word[`TQJ_IHDR_ORBIT] != orbit_now) |
               ((s != 0) & hdr_seen[0] & (word != ref_word));
      vtx_miss[s] = hdr_seen[s] & word[`TQJ_IHDR_VTX_MISS];
      in_trunc[s] = hdr_seen[s] & word[`TQJ_IHDR_IN_TRUNC];
      link_err[s] = hdr_seen[s] & word[`TQJ_IHDR_LINK_ERR];
    end
  end

  assign align_err_now = {`TQJ_NSTREAM{hdr}} & bad;
  assign vtx_miss_now  = |vtx_miss;
  assign in_trunc_now  = |in_trunc;
  assign link_err_now  = |link_err;

  // ===========================================================================
  // Frame beat and counters
  // ===========================================================================
  wire last = aligned_reg & (beat_reg == LAST_BEAT);

  assign beat_next = align_now ? FIRST_BEAT : last ? {BEAT_W{1'b0}} :
                     aligned_reg ? beat_reg + 1'b1 : {BEAT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      aligned_reg     <= 1'b0;
      beat_reg        <= {BEAT_W{1'b0}};
      pos_reg         <= {POS_W{1'b0}};
      bx_reg          <= {`TQJ_BX_W{1'b0}};
      orbit_bx_reg    <= {`TQJ_BX_W{1'b0}};
      event_reg       <= {`TQJ_EVNUM_W{1'b0}};
      orbit_count_reg <= {`TQJ_EVNUM_W{1'b0}};
      align_err_reg   <= {`TQJ_NSTREAM{1'b0}};
    end else begin
      aligned_reg   <= aligned_reg | align_now;
      beat_reg      <= beat_next;
      align_err_reg <= align_err_now;
      if (hdr) begin
        pos_reg         <= pos_now;
        bx_reg          <= bx_start;
        event_reg       <= event_start;
        orbit_count_reg <= orbit_start;
      end
      if (align_now) begin
        orbit_bx_reg <= ref_word[`TQJ_IHDR_BX];
      end
    end
  end

  assign active      = (aligned_reg | align_now) & rst_n;
  assign beat        = beat_reg;
  assign aligned     = aligned_reg | align_now;
  assign orbit_count = hdr ? orbit_start : orbit_count_reg;
  assign align_err   = align_err_reg;

endmodule
