// =============================================================================
// tq_link_pair.v : pipelined delta-R-squared and cone test
// =============================================================================
`include "tq_defs.vh"

module tq_link_pair (
    input  wire                 clk,
    input  wire [`TQ_LOC_W-1:0] a_eta,
    input  wire [`TQ_LOC_W-1:0] a_phi,
    input  wire [`TQ_LOC_W-1:0] b_eta,
    input  wire [`TQ_LOC_W-1:0] b_phi,
    input  wire                 pair_ok,
    input  wire [`TQ_DR2_W-2:0] cone_sq,
    output reg  [`TQ_DR2_W-1:0] dr2_reg,
    output reg                  hit_reg
);

  localparam DIFF_W = `TQ_LOC_W + 1;
  localparam MAG_W = `TQ_CONE_W;
  localparam SQ_W = 2 * MAG_W;

  // |a - b| clamped to 127, from one subtractor
  function automatic [MAG_W-1:0] clamp_mag;
    input [DIFF_W-1:0] diff;
    reg negative;
    reg high_ones;
    reg high_zeros;
    begin
      negative   = diff[DIFF_W-1];
      high_ones  = &diff[DIFF_W-2:MAG_W];
      high_zeros = ~|diff[DIFF_W-2:MAG_W];
      if (negative) begin
        if (high_ones && (|diff[MAG_W-1:0])) begin
          clamp_mag = ~diff[MAG_W-1:0] + 1'b1;
        end else begin
          clamp_mag = `TQ_DR_CLAMP;
        end
      end else if (high_zeros) begin
        clamp_mag = diff[MAG_W-1:0];
      end else begin
        clamp_mag = `TQ_DR_CLAMP;
      end
    end
  endfunction

  // Written out as a squarer so that synthesis does not build a full
  // 7x7 multiplier: the cross terms appear once, shifted left by one.
  function automatic [SQ_W-1:0] square;
    input [MAG_W-1:0] x;
    integer i;
    integer j;
    begin
      square = {SQ_W{1'b0}};
      for (i = 0; i < MAG_W; i = i + 1) begin
        square = square + ({{(SQ_W - 1) {1'b0}}, x[i]} << (2 * i));
        for (j = i + 1; j < MAG_W; j = j + 1) begin
          square = square + ({{(SQ_W - 1) {1'b0}}, x[i] & x[j]} << (i + j + 1));
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Clamped absolute differences
  // ---------------------------------------------------------------------------
  wire [DIFF_W-1:0] eta_diff = {a_eta[`TQ_LOC_W-1], a_eta} - {b_eta[`TQ_LOC_W-1], b_eta};
  wire [DIFF_W-1:0] phi_diff = {a_phi[`TQ_LOC_W-1], a_phi} - {b_phi[`TQ_LOC_W-1], b_phi};

  reg  [ MAG_W-1:0] eta_clamp_reg;
  reg  [ MAG_W-1:0] phi_clamp_reg;
  reg               ok_reg;

  always @(posedge clk) begin
    eta_clamp_reg <= clamp_mag(eta_diff);
    phi_clamp_reg <= clamp_mag(phi_diff);
    ok_reg        <= pair_ok;
  end

  // ---------------------------------------------------------------------------
  // Squares and cone test
  // ---------------------------------------------------------------------------
  wire [`TQ_DR2_W-1:0] dr2 = {1'b0, square(eta_clamp_reg)} + {1'b0, square(phi_clamp_reg)};

  always @(posedge clk) begin
    dr2_reg <= dr2;
    hit_reg <= ok_reg && (dr2 <= {1'b0, cone_sq});
  end

endmodule
