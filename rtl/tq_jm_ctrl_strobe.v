// =============================================================================
// tq_jm_ctrl_strobe.v : one strobe at a fixed cycle of every event
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_ctrl_strobe #(
    parameter TIME   = `TQJ_T_MET_START,
    parameter HIST   = 4,
    parameter BEAT_W = 6
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [         BEAT_W-1:0] beat_next,
    // a strobe reads one history entry only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [HIST*`TQJ_TAG_W-1:0] hist_next,
    input  wire [           HIST-1:0] hist_valid_next,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       hit_next,
    output wire [     `TQJ_TAG_W-1:0] tag_next,
    output wire                       strobe,
    output wire [     `TQJ_TAG_W-1:0] tag
);

  // ===========================================================================
  // Slot decode
  // ===========================================================================
  // The strobe falls DELAY cycles after the event's header cycle, so AGO
  // events have started since.  History entry 0 is the newest event whose
  // header cycle is over, so on a header cycle the event sits one entry
  // nearer the front.
  localparam integer DELAY = TIME - `TQJ_T_ING_HDR;
  localparam integer AGO = DELAY / `TQJ_FRAME;
  localparam integer PHASE = DELAY % `TQJ_FRAME;
  localparam integer SLOT = (PHASE == 0) ? AGO - 1 : AGO;
  localparam [BEAT_W-1:0] BEAT = PHASE[BEAT_W-1:0];

  assign hit_next = hist_valid_next[SLOT] & (beat_next == BEAT);
  assign tag_next = hist_next[SLOT*`TQJ_TAG_W+:`TQJ_TAG_W];

  // ===========================================================================
  // Output registers
  // ===========================================================================
  reg                  strobe_reg;
  reg [`TQJ_TAG_W-1:0] tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      strobe_reg <= 1'b0;
      tag_reg    <= {`TQJ_TAG_W{1'b0}};
    end else begin
      strobe_reg <= hit_next;
      if (hit_next) begin
        tag_reg <= tag_next;
      end
    end
  end

  assign strobe = strobe_reg;
  assign tag    = tag_reg;

endmodule
