// =============================================================================
// tq_jm_ctrl_cfg.v : configuration banks and epoch
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_ctrl_cfg (
    input  wire                  clk,
    input  wire                  aresetn,
    input  wire                  presetn,
    input  wire [`TQJ_CFG_W-1:0] cfg_default,
    input  wire [`TQJ_CFG_W-1:0] stage,
    input  wire                  snapshot,
    output wire                  epoch,
    output wire [`TQJ_CFG_W-1:0] cfg_bank0,
    output wire [`TQJ_CFG_W-1:0] cfg_bank1
);

  reg                   epoch_reg;
  reg  [`TQJ_CFG_W-1:0] bank0_reg;
  reg  [`TQJ_CFG_W-1:0] bank1_reg;

  // Banks return to their defaults only when both resets are low together,
  // so either reset alone leaves the datapath on its committed set.
  wire                  defaults = ~aresetn & ~presetn;

  // snapshot into the bank not in use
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
