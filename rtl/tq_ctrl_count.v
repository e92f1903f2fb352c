// =============================================================================
// tq_ctrl_count.v : saturating 32-bit status counter
// =============================================================================
`include "tq_defs.vh"

module tq_ctrl_count #(
    parameter INC_W = 1,
    parameter CNT_W = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire [INC_W-1:0] inc,
    output wire [CNT_W-1:0] value
);

  reg  [CNT_W-1:0] count_reg;
  wire [  CNT_W:0] sum;
  reg  [CNT_W-1:0] count_next;

  assign sum = {1'b0, count_reg} + {{(CNT_W + 1 - INC_W) {1'b0}}, inc};

  // A clear meeting an increment keeps the increment, so no event is lost.
  always @* begin
    if (clear) begin
      count_next = {{(CNT_W - INC_W) {1'b0}}, inc};
    end else if (sum[CNT_W]) begin
      count_next = {CNT_W{1'b1}};
    end else begin
      count_next = sum[CNT_W-1:0];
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
