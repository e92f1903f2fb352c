// =============================================================================
// tq_puppi_msb.v : index of the highest set bit
// =============================================================================

module tq_puppi_msb #(
    parameter WIDTH   = 36,
    parameter INDEX_W = 6
) (
    input  wire [  WIDTH-1:0] value,
    output reg  [INDEX_W-1:0] index
);

  // A zero value gives index 0; callers flag that case themselves.
  integer bit_index;
  always @* begin
    index = {INDEX_W{1'b0}};
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      if (value[bit_index]) index = bit_index[INDEX_W-1:0];
    end
  end

endmodule
