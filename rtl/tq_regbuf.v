// =============================================================================
// tq_regbuf.v : per-region fill lists and double-buffered read bank
// =============================================================================
`include "tq_defs.vh"

module tq_regbuf (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire                                        lane_sof,
    input  wire [                       `TQ_TAG_W-1:0] lane_tag,
    input  wire [`TQ_NREG*`TQ_NTRK_LINK*`TQ_TRK_W-1:0] lane_trk,
    input  wire [          `TQ_NREG*`TQ_NTRK_LINK-1:0] lane_trk_valid,
    input  wire [ `TQ_NREG*`TQ_NHAD_LINK*`TQ_CL_W-1:0] lane_had,
    input  wire [          `TQ_NREG*`TQ_NHAD_LINK-1:0] lane_had_valid,
    input  wire [  `TQ_NREG*`TQ_NEM_LINK*`TQ_CL_W-1:0] lane_em,
    input  wire [           `TQ_NREG*`TQ_NEM_LINK-1:0] lane_em_valid,
    input  wire [  `TQ_NREG*`TQ_NMU_LINK*`TQ_CL_W-1:0] lane_mu,
    input  wire [           `TQ_NREG*`TQ_NMU_LINK-1:0] lane_mu_valid,
    input  wire                                        rb_rd,
    input  wire [                    `TQ_REGION_W-1:0] rb_rd_region,
    // checked against rb_tag by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                       `TQ_TAG_W-1:0] rb_rd_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                        rb_valid,
    output wire [                    `TQ_REGION_W-1:0] rb_region,
    output wire [                       `TQ_TAG_W-1:0] rb_tag,
    output wire [                   `TQ_TRK_BUS_W-1:0] rb_trk,
    output wire [                        `TQ_NTRK-1:0] rb_trk_valid,
    output wire [                   `TQ_HAD_BUS_W-1:0] rb_had,
    output wire [                        `TQ_NHAD-1:0] rb_had_valid,
    output wire [                    `TQ_EM_BUS_W-1:0] rb_em,
    output wire [                         `TQ_NEM-1:0] rb_em_valid,
    output wire [                    `TQ_MU_BUS_W-1:0] rb_mu,
    output wire [                         `TQ_NMU-1:0] rb_mu_valid
);

  // ===========================================================================
  // Region record layout in the read bank
  // ===========================================================================
  // one region: track, hadronic, EM and muon records, valids kept apart
  localparam TRK_LO = 0;
  localparam HAD_LO = TRK_LO + `TQ_TRK_BUS_W;
  localparam EM_LO = HAD_LO + `TQ_HAD_BUS_W;
  localparam MU_LO = EM_LO + `TQ_EM_BUS_W;
  localparam DATA_W = MU_LO + `TQ_MU_BUS_W;
  localparam TRK_V_LO = 0;
  localparam HAD_V_LO = TRK_V_LO + `TQ_NTRK;
  localparam EM_V_LO = HAD_V_LO + `TQ_NHAD;
  localparam MU_V_LO = EM_V_LO + `TQ_NEM;
  localparam VALID_W = MU_V_LO + `TQ_NMU;

  localparam TRK_LANE_W = `TQ_NTRK_LINK * `TQ_TRK_W;
  localparam HAD_LANE_W = `TQ_NHAD_LINK * `TQ_CL_W;
  localparam EM_LANE_W = `TQ_NEM_LINK * `TQ_CL_W;
  localparam MU_LANE_W = `TQ_NMU_LINK * `TQ_CL_W;

  // ===========================================================================
  // Fill lists
  // ===========================================================================
  wire [ `TQ_NREG*DATA_W-1:0] fill;
  wire [`TQ_NREG*VALID_W-1:0] fill_valid;

  genvar r;
  generate
    for (r = 0; r < `TQ_NREG; r = r + 1) begin : g_region
      tq_regbuf_list #(
          .DEPTH(`TQ_NTRK),
          .LANES(`TQ_NTRK_LINK),
          .WIDTH(`TQ_TRK_W)
      ) u_trk (
          .clk       (clk),
          .rst_n     (rst_n),
          .restart   (lane_sof),
          .lane      (lane_trk[r*TRK_LANE_W+:TRK_LANE_W]),
          .lane_valid(lane_trk_valid[r*`TQ_NTRK_LINK+:`TQ_NTRK_LINK]),
          .list      (fill[r*DATA_W+TRK_LO+:`TQ_TRK_BUS_W]),
          .list_valid(fill_valid[r*VALID_W+TRK_V_LO+:`TQ_NTRK])
      );

      tq_regbuf_list #(
          .DEPTH(`TQ_NHAD),
          .LANES(`TQ_NHAD_LINK),
          .WIDTH(`TQ_CL_W)
      ) u_had (
          .clk       (clk),
          .rst_n     (rst_n),
          .restart   (lane_sof),
          .lane      (lane_had[r*HAD_LANE_W+:HAD_LANE_W]),
          .lane_valid(lane_had_valid[r*`TQ_NHAD_LINK+:`TQ_NHAD_LINK]),
          .list      (fill[r*DATA_W+HAD_LO+:`TQ_HAD_BUS_W]),
          .list_valid(fill_valid[r*VALID_W+HAD_V_LO+:`TQ_NHAD])
      );

      tq_regbuf_list #(
          .DEPTH(`TQ_NEM),
          .LANES(`TQ_NEM_LINK),
          .WIDTH(`TQ_CL_W)
      ) u_em (
          .clk       (clk),
          .rst_n     (rst_n),
          .restart   (lane_sof),
          .lane      (lane_em[r*EM_LANE_W+:EM_LANE_W]),
          .lane_valid(lane_em_valid[r*`TQ_NEM_LINK+:`TQ_NEM_LINK]),
          .list      (fill[r*DATA_W+EM_LO+:`TQ_EM_BUS_W]),
          .list_valid(fill_valid[r*VALID_W+EM_V_LO+:`TQ_NEM])
      );

      tq_regbuf_list #(
          .DEPTH(`TQ_NMU),
          .LANES(`TQ_NMU_LINK),
          .WIDTH(`TQ_CL_W)
      ) u_mu (
          .clk       (clk),
          .rst_n     (rst_n),
          .restart   (lane_sof),
          .lane      (lane_mu[r*MU_LANE_W+:MU_LANE_W]),
          .lane_valid(lane_mu_valid[r*`TQ_NMU_LINK+:`TQ_NMU_LINK]),
          .list      (fill[r*DATA_W+MU_LO+:`TQ_MU_BUS_W]),
          .list_valid(fill_valid[r*VALID_W+MU_V_LO+:`TQ_NMU])
      );
    end
  endgenerate

  // ===========================================================================
  // Read bank
  // ===========================================================================
  // The finished event's lists are copied on lane_sof, while the fill lists
  // restart with the lanes of the same cycle.
  reg [ `TQ_NREG*DATA_W-1:0] bank_reg;
  reg [`TQ_NREG*VALID_W-1:0] bank_valid_reg;
  reg [       `TQ_TAG_W-1:0] bank_tag_reg;
  reg [       `TQ_TAG_W-1:0] fill_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_valid_reg <= {`TQ_NREG * VALID_W{1'b0}};
    end else if (lane_sof) begin
      bank_valid_reg <= fill_valid;
    end
  end

  always @(posedge clk) begin
    if (lane_sof) begin
      bank_reg     <= fill;
      bank_tag_reg <= fill_tag_reg;
      fill_tag_reg <= lane_tag;
    end
  end

  // ===========================================================================
  // Region read
  // ===========================================================================
  wire [`TQ_NREG-1:0] region_hit;

  generate
    for (r = 0; r < `TQ_NREG; r = r + 1) begin : g_hit
      localparam [`TQ_REGION_W-1:0] INDEX = r;
      assign region_hit[r] = (rb_rd_region == INDEX);
    end
  endgenerate

  reg     [ DATA_W-1:0] region_data;
  reg     [VALID_W-1:0] region_valid;
  integer               region;

  always @* begin
    region_data  = {DATA_W{1'b0}};
    region_valid = {VALID_W{1'b0}};
    for (region = 0; region < `TQ_NREG; region = region + 1) begin
      if (region_hit[region]) begin
        region_data  = region_data | bank_reg[region*DATA_W+:DATA_W];
        region_valid = region_valid | bank_valid_reg[region*VALID_W+:VALID_W];
      end
    end
  end

  reg                     rb_valid_reg;
  reg [ `TQ_REGION_W-1:0] rb_region_reg;
  reg [    `TQ_TAG_W-1:0] rb_tag_reg;
  reg [`TQ_TRK_BUS_W-1:0] rb_trk_reg;
  reg [     `TQ_NTRK-1:0] rb_trk_valid_reg;
  reg [`TQ_HAD_BUS_W-1:0] rb_had_reg;
  reg [     `TQ_NHAD-1:0] rb_had_valid_reg;
  reg [ `TQ_EM_BUS_W-1:0] rb_em_reg;
  reg [      `TQ_NEM-1:0] rb_em_valid_reg;
  reg [ `TQ_MU_BUS_W-1:0] rb_mu_reg;
  reg [      `TQ_NMU-1:0] rb_mu_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_valid_reg     <= 1'b0;
      rb_trk_valid_reg <= {`TQ_NTRK{1'b0}};
      rb_had_valid_reg <= {`TQ_NHAD{1'b0}};
      rb_em_valid_reg  <= {`TQ_NEM{1'b0}};
      rb_mu_valid_reg  <= {`TQ_NMU{1'b0}};
    end else begin
      rb_valid_reg <= rb_rd;
      if (rb_rd) begin
        rb_trk_valid_reg <= region_valid[TRK_V_LO+:`TQ_NTRK];
        rb_had_valid_reg <= region_valid[HAD_V_LO+:`TQ_NHAD];
        rb_em_valid_reg  <= region_valid[EM_V_LO+:`TQ_NEM];
        rb_mu_valid_reg  <= region_valid[MU_V_LO+:`TQ_NMU];
      end
    end
  end

  always @(posedge clk) begin
    if (rb_rd) begin
      rb_region_reg <= rb_rd_region;
      rb_tag_reg    <= bank_tag_reg;
      rb_trk_reg    <= region_data[TRK_LO+:`TQ_TRK_BUS_W];
      rb_had_reg    <= region_data[HAD_LO+:`TQ_HAD_BUS_W];
      rb_em_reg     <= region_data[EM_LO+:`TQ_EM_BUS_W];
      rb_mu_reg     <= region_data[MU_LO+:`TQ_MU_BUS_W];
    end
  end

  assign rb_valid     = rb_valid_reg;
  assign rb_region    = rb_region_reg;
  assign rb_tag       = rb_tag_reg;
  assign rb_trk       = rb_trk_reg;
  assign rb_trk_valid = rb_trk_valid_reg;
  assign rb_had       = rb_had_reg;
  assign rb_had_valid = rb_had_valid_reg;
  assign rb_em        = rb_em_reg;
  assign rb_em_valid  = rb_em_valid_reg;
  assign rb_mu        = rb_mu_reg;
  assign rb_mu_valid  = rb_mu_valid_reg;

endmodule
