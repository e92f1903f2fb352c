// =============================================================================
// tq_regbuf_chk.sv : bound assertions for tq_regbuf
// =============================================================================
`include "tq_defs.vh"

module tq_regbuf_chk #(
    parameter DATA_W  = 2005,
    parameter VALID_W = 51
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        rb_rd,
    input logic [                 2:0] rb_rd_region,
    input logic [       `TQ_TAG_W-1:0] rb_rd_tag,
    input logic                        rb_valid,
    input logic [                 2:0] rb_region,
    input logic [       `TQ_TAG_W-1:0] rb_tag,
    input logic [        `TQ_NTRK-1:0] rb_trk_valid,
    input logic [        `TQ_NHAD-1:0] rb_had_valid,
    input logic [         `TQ_NEM-1:0] rb_em_valid,
    input logic [         `TQ_NMU-1:0] rb_mu_valid,
    // only the pT fields of the records are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ `TQ_NREG*DATA_W-1:0] fill,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [`TQ_NREG*VALID_W-1:0] fill_valid
);

  // Flops start random in simulation, so nothing is checked before the first
  // reset has been applied.
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;
  wire off = !rst_n || !armed;

  // same layout as the fill and bank vectors of tq_regbuf
  localparam int NTYPE = 4;
  localparam int TRK_N = `TQ_NTRK;
  localparam int HAD_N = `TQ_NHAD;
  localparam int EM_N = `TQ_NEM;
  localparam int MU_N = `TQ_NMU;
  localparam int TRK_W = `TQ_TRK_W;
  localparam int CL_W = `TQ_CL_W;
  localparam int HAD_LO = TRK_N * TRK_W;
  localparam int EM_LO = HAD_LO + HAD_N * CL_W;
  localparam int MU_LO = EM_LO + EM_N * CL_W;
  localparam int DEPTH[NTYPE] = '{TRK_N, HAD_N, EM_N, MU_N};
  localparam int WIDTH[NTYPE] = '{TRK_W, CL_W, CL_W, CL_W};
  localparam int DATA_LO[NTYPE] = '{0, HAD_LO, EM_LO, MU_LO};
  localparam int VALID_LO[NTYPE] = '{0, TRK_N, TRK_N + HAD_N, TRK_N + HAD_N + EM_N};

  // ===========================================================================
  // Fill lists sorted and packed
  // ===========================================================================
  for (genvar r = 0; r < `TQ_NREG; r++) begin : g_region
    for (genvar t = 0; t < NTYPE; t++) begin : g_type
      for (genvar i = 0; i + 1 < DEPTH[t]; i++) begin : g_entry
        localparam int V = r * VALID_W + VALID_LO[t] + i;
        localparam int P = r * DATA_W + DATA_LO[t] + i * WIDTH[t];

        a_fill_packed :
        assert property (@(posedge clk) disable iff (off) fill_valid[V+1] |-> fill_valid[V]);

        a_fill_sorted :
        assert property (@(posedge clk) disable iff (off)
            fill_valid[V+1] |-> fill[P+:`TQ_PT_W] >= fill[P+WIDTH[t]+:`TQ_PT_W]);
      end
    end
  end

  // ===========================================================================
  // Region read
  // ===========================================================================
  a_rd_region :
  assert property (@(posedge clk) disable iff (off) rb_rd |-> rb_rd_region < `TQ_NREG);

  a_valid_after_rd :
  assert property (@(posedge clk) disable iff (off) rb_rd |=> rb_valid);

  a_valid_only_after_rd :
  assert property (@(posedge clk) disable iff (off) rb_valid |-> $past(rb_rd));

  a_region :
  assert property (@(posedge clk) disable iff (off) rb_rd |=> rb_region == $past(rb_rd_region));

  a_tag :
  assert property (@(posedge clk) disable iff (off) rb_rd |=> rb_tag == $past(rb_rd_tag));

  // valid bits packed from entry 0
  wire trk_packed = (rb_trk_valid & (rb_trk_valid + 1'b1)) == '0;
  wire had_packed = (rb_had_valid & (rb_had_valid + 1'b1)) == '0;
  wire em_packed = (rb_em_valid & (rb_em_valid + 1'b1)) == '0;
  wire mu_packed = (rb_mu_valid & (rb_mu_valid + 1'b1)) == '0;
  wire out_packed = trk_packed && had_packed && em_packed && mu_packed;

  a_out_packed :
  assert property (@(posedge clk) disable iff (off) rb_valid |-> out_packed);

endmodule

bind tq_regbuf tq_regbuf_chk #(
    .DATA_W (DATA_W),
    .VALID_W(VALID_W)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rb_rd       (rb_rd),
    .rb_rd_region(rb_rd_region),
    .rb_rd_tag   (rb_rd_tag),
    .rb_valid    (rb_valid),
    .rb_region   (rb_region),
    .rb_tag      (rb_tag),
    .rb_trk_valid(rb_trk_valid),
    .rb_had_valid(rb_had_valid),
    .rb_em_valid (rb_em_valid),
    .rb_mu_valid (rb_mu_valid),
    .fill        (fill),
    .fill_valid  (fill_valid)
);
