// =============================================================================
// tq_jm_ctrl_count.v : saturating status counter
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_ctrl_count #(
    parameter CNT_W = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             inc,
    output wire [CNT_W-1:0] value
);

  reg  [CNT_W-1:0] count_reg;
  reg  [CNT_W-1:0] count_next;
  wire             full = &count_reg;

  // A clear that meets an increment leaves a count of one, so the event on
  // the clear cycle is not lost.
  always @* begin
    if (clear) begin
      count_next = {{(CNT_W - 1) {1'b0}}, inc};
    end else if (inc & ~full) begin
      count_next = count_reg + 1'b1;
    end else begin
      count_next = count_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {CNT_W{1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

  assign value = count_reg;

endmodule
