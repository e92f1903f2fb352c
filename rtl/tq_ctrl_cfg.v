// =============================================================================
// tq_ctrl_cfg.v : configuration banks and epoch
// =============================================================================
`include "tq_defs.vh"

module tq_ctrl_cfg #(
    parameter CFG_W = `TQ_CFG_W
) (
    input  wire             clk,
    input  wire             aresetn,
    input  wire             presetn,
    input  wire [CFG_W-1:0] cfg_default,
    input  wire [CFG_W-1:0] stage,
    input  wire             snapshot,
    output wire             epoch,
    output wire [CFG_W-1:0] cfg_bank0,
    output wire [CFG_W-1:0] cfg_bank1
);

  reg              epoch_reg;
  reg  [CFG_W-1:0] bank0_reg;
  reg  [CFG_W-1:0] bank1_reg;

  // Only both resets together restore the defaults, so either reset alone
  // leaves the datapath on the last committed set.
  wire             defaults = ~aresetn & ~presetn;

  // the snapshot fills the bank not in use and flips the epoch to it
  always @(posedge clk) begin
    if (defaults) begin
      epoch_reg <= 1'b0;
      bank0_reg <= cfg_default;
      bank1_reg <= cfg_default;
    end else if (snapshot) begin
      epoch_reg <= ~epoch_reg;
      if (epoch_reg) begin
        bank0_reg <= stage;
      end else begin
        bank1_reg <= stage;
      end
    end
  end

  assign epoch     = epoch_reg;
  assign cfg_bank0 = bank0_reg;
  assign cfg_bank1 = bank1_reg;

endmodule
