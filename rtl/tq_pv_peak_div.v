// =============================================================================
// tq_pv_peak_div.v : restoring quotient floor(2^s N / S)
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pv_peak_div (
    input  wire                   clk,
    input  wire [`TQV_NSUM_W-1:0] num,
    input  wire [`TQV_WSUM_W-1:0] divisor,
    output wire [   `TQV_Q_W-1:0] quotient
);

  localparam STEPS = `TQV_Q_W;
  localparam REM_W = `TQV_NSUM_W;
  localparam DIV_W = `TQV_WSUM_W;

  // ===========================================================================
  // Steps
  // ===========================================================================
  // N is at most 3S, so the first step compares with 2S and the second with
  // S, which gives the two quotient bits at and above 2^s. Every later step
  // doubles the remainder, which stays below S, and compares with S. A
  // register follows every second step and the last one.
  genvar i;
  generate
    for (i = 0; i < STEPS; i = i + 1) begin : g_step
      localparam [STEPS-1:0] BIT = 1 << (STEPS - 1 - i);

      wire [REM_W-1:0] rem_in;
      wire [DIV_W-1:0] div_in;
      wire [STEPS-1:0] quo_in;
      wire [REM_W-1:0] partial;
      wire [REM_W-1:0] subtrahend;
      wire [  REM_W:0] trial;
      wire             fits;
      wire [STEPS-1:0] quo_next;

      if (i == 0) begin : g_first
        assign rem_in = num;
        assign div_in = divisor;
        assign quo_in = {STEPS{1'b0}};
      end else if ((i - 1) % 2 == 1) begin : g_after_reg
        assign rem_in = g_step[i-1].g_mid.g_reg.rem_reg;
        assign div_in = g_step[i-1].g_mid.g_reg.div_reg;
        assign quo_in = g_step[i-1].g_mid.g_reg.quo_reg;
      end else begin : g_after_wire
        assign rem_in = g_step[i-1].g_mid.rem_next;
        assign div_in = g_step[i-1].div_in;
        assign quo_in = g_step[i-1].quo_next;
      end

      // compare and subtract
      if (i == 0) begin : g_double
        assign partial    = rem_in;
        assign subtrahend = {div_in, 1'b0};
      end else if (i == 1) begin : g_single
        assign partial    = rem_in;
        assign subtrahend = {1'b0, div_in};
      end else begin : g_shift
        assign partial    = rem_in << 1;
        assign subtrahend = {1'b0, div_in};
      end

      assign trial    = {1'b0, partial} - {1'b0, subtrahend};
      assign fits     = ~trial[REM_W];
      assign quo_next = fits ? (quo_in | BIT) : quo_in;

      // stage registers
      if (i == STEPS - 1) begin : g_last
        reg [STEPS-1:0] quo_reg;
        always @(posedge clk) begin
          quo_reg <= quo_next;
        end
      end else begin : g_mid
        wire [REM_W-1:0] rem_next;

        assign rem_next = fits ? trial[REM_W-1:0] : partial;

        if (i % 2 == 1) begin : g_reg
          reg [REM_W-1:0] rem_reg;
          reg [DIV_W-1:0] div_reg;
          reg [STEPS-1:0] quo_reg;
          always @(posedge clk) begin
            rem_reg <= rem_next;
            div_reg <= div_in;
            quo_reg <= quo_next;
          end
        end
      end
    end
  endgenerate

  assign quotient = g_step[STEPS-1].g_last.quo_reg;

endmodule
