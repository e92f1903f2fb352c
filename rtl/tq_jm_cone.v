// =============================================================================
// tq_jm_cone.v : two seeded-cone engines alternating by event parity
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jm_cone (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [`TQJ_NCAND*`TQJ_CAND_W-1:0] fill_bank,
    input  wire                              cone_load,
    input  wire                              cone_load_sel,
    // the event number is checked by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            `TQJ_TAG_W-1:0] cone_load_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [            `TQJ_CFG_W-1:0] cfg_bank0,
    input  wire [            `TQJ_CFG_W-1:0] cfg_bank1,
    input  wire                              os_rank,
    input  wire                              os_rank_sel,
    output wire [  `TQJ_NJET*`TQJ_JET_W-1:0] cone_jets,
    output wire                              cone_trunc
);

  localparam JETS_W = `TQJ_NJET * `TQJ_JET_W;

  // ===========================================================================
  // Engines
  // ===========================================================================
  wire [JETS_W-1:0] engine0_jets;
  wire [JETS_W-1:0] engine1_jets;
  wire              engine0_trunc;
  wire              engine1_trunc;

  tq_jm_cone_engine #(
      .NCAND(`TQJ_NCAND),
      .NJET (`TQJ_NJET)
  ) u_engine0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (cone_load & ~cone_load_sel),
      .load_epoch(cone_load_tag[`TQJ_TAG_EPOCH]),
      .fill_bank (fill_bank),
      .cfg_bank0 (cfg_bank0),
      .cfg_bank1 (cfg_bank1),
      .jets      (engine0_jets),
      .trunc     (engine0_trunc)
  );

  tq_jm_cone_engine #(
      .NCAND(`TQJ_NCAND),
      .NJET (`TQJ_NJET)
  ) u_engine1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (cone_load & cone_load_sel),
      .load_epoch(cone_load_tag[`TQJ_TAG_EPOCH]),
      .fill_bank (fill_bank),
      .cfg_bank0 (cfg_bank0),
      .cfg_bank1 (cfg_bank1),
      .jets      (engine1_jets),
      .trunc     (engine1_trunc)
  );

  // ===========================================================================
  // Results of the ranked event
  // ===========================================================================
  // Zero outside the os_rank cycle, so tq_jm_outsort sees nothing stale.
  assign cone_jets  = {JETS_W{os_rank}} & (os_rank_sel ? engine1_jets : engine0_jets);
  assign cone_trunc = os_rank & (os_rank_sel ? engine1_trunc : engine0_trunc);

endmodule
