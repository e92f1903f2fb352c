// =============================================================================
// tq_pv_ingress_link.v : one track link, framing and selection
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pv_ingress_link (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  s_tvalid,
    // header and track fields only, the rest of the word is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          63:0] s_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                  s_tlast,
    input  wire                  s_tuser,
    input  wire                  frame_on,
    input  wire [           5:0] frame_cycle,
    input  wire [ `TQV_BX_W-1:0] exp_bx,
    input  wire                  exp_orbit,
    input  wire [ `TQV_PT_W-1:0] pt_min,
    input  wire [ `TQV_PT_W-1:0] pt_max,
    input  wire [`TQV_ETA_W-1:0] eta_max,
    output wire                  hdr_valid,
    output wire                  hdr_orbit,
    output wire [ `TQV_BX_W-1:0] hdr_bx,
    output wire                  align_err,
    output wire                  proto_err,
    output wire                  sel_valid,
    output wire [ `TQV_WT_W-1:0] sel_weight,
    output wire [`TQV_BIN_W-1:0] sel_bin
);

  localparam CYCLE_W = 6;
  localparam [CYCLE_W-1:0] CYCLE_LAST = `TQV_FRAME - 1;
  localparam ABS_W = `TQV_ETA_W + 1;

  localparam LINK_W = 2;
  localparam [LINK_W-1:0] LINK_DROP = 2'd0;
  localparam [LINK_W-1:0] LINK_OPEN = 2'd1;
  localparam [LINK_W-1:0] LINK_CLOSED = 2'd2;

  // ===========================================================================
  // Input register
  // ===========================================================================
  reg                  in_valid_reg;
  reg                  in_last_reg;
  reg                  in_user_reg;
  reg [ `TQV_BX_W-1:0] in_bx_reg;
  reg                  in_orbit_reg;
  reg [ `TQV_PT_W-1:0] in_pt_reg;
  reg [`TQV_ETA_W-1:0] in_eta_reg;
  reg [ `TQV_Z0_W-1:0] in_z0_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_tvalid;
    end
  end

  always @(posedge clk) begin
    in_last_reg  <= s_tlast;
    in_user_reg  <= s_tuser;
    in_bx_reg    <= s_tdata[`TQV_IHDR_BX];
    in_orbit_reg <= s_tdata[`TQV_IHDR_ORBIT];
    in_pt_reg    <= s_tdata[`TQV_TRK_PT];
    in_eta_reg   <= s_tdata[`TQV_TRK_ETA];
    in_z0_reg    <= s_tdata[`TQV_TRK_Z0];
  end

  assign hdr_valid = in_valid_reg & in_user_reg;
  assign hdr_orbit = in_orbit_reg;
  assign hdr_bx    = in_bx_reg;

  // ===========================================================================
  // Framing
  // ===========================================================================
  reg  [LINK_W-1:0] link_reg;
  reg  [LINK_W-1:0] link_next;
  reg               accept;
  reg               proto_next;
  reg               align_next;
  reg               align_err_reg;
  reg               proto_err_reg;
  wire              frame_start;
  wire              frame_body;
  wire              frame_last;
  wire              track_beat;

  assign frame_start = frame_on & (frame_cycle == {CYCLE_W{1'b0}});
  assign frame_body  = frame_on & (frame_cycle != {CYCLE_W{1'b0}}) & (frame_cycle <= CYCLE_LAST);
  assign frame_last  = frame_on & (frame_cycle == CYCLE_LAST);
  assign track_beat  = in_valid_reg & ~in_user_reg;

  always @* begin
    link_next  = LINK_DROP;
    accept     = 1'b0;
    proto_next = 1'b0;
    align_next = 1'b0;
    if (frame_start) begin
      if (hdr_valid) begin
        link_next  = in_last_reg ? LINK_CLOSED : LINK_OPEN;
        align_next = (in_bx_reg != exp_bx) | (in_orbit_reg != exp_orbit);
      end else begin
        proto_next = 1'b1;
      end
    end else if (frame_body) begin
      link_next = link_reg;
      if (hdr_valid) begin
        proto_next = (link_reg != LINK_DROP);
        link_next  = LINK_DROP;
      end else if (track_beat) begin
        case (link_reg)
          LINK_OPEN: begin
            accept = 1'b1;
            if (in_last_reg) link_next = LINK_CLOSED;
          end
          LINK_CLOSED: proto_next = 1'b1;
          default: ;
        endcase
      end

      // tlast missing
      if (frame_last && link_next == LINK_OPEN) proto_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      link_reg      <= LINK_DROP;
      align_err_reg <= 1'b0;
      proto_err_reg <= 1'b0;
    end else begin
      link_reg      <= link_next;
      align_err_reg <= align_next;
      proto_err_reg <= proto_next;
    end
  end

  assign align_err = align_err_reg;
  assign proto_err = proto_err_reg;

  // ===========================================================================
  // Cuts, weight and bin
  // ===========================================================================
  wire [     ABS_W-1:0] eta_ext;
  wire [     ABS_W-1:0] eta_abs;
  wire                  pass;
  wire [ `TQV_PT_W-1:0] weight;
  // the bits below the bin are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ `TQV_Z0_W-1:0] z0_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                   sel_valid_reg;
  reg  [ `TQV_WT_W-1:0] sel_weight_reg;
  reg  [`TQV_BIN_W-1:0] sel_bin_reg;

  // |ETA| at 13 bits, so -2048 gives 2048
  assign eta_ext   = {in_eta_reg[`TQV_ETA_W-1], in_eta_reg};
  assign eta_abs   = eta_ext[ABS_W-1] ? -eta_ext : eta_ext;
  assign pass      = (in_pt_reg >= pt_min) & (eta_abs <= {1'b0, eta_max});
  assign weight    = (in_pt_reg < pt_max) ? in_pt_reg : pt_max;

  // Z0 + 512 is Z0 with its sign bit inverted
  assign z0_offset = {~in_z0_reg[`TQV_Z0_W-1], in_z0_reg[`TQV_Z0_W-2:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_reg <= 1'b0;
    end else begin
      sel_valid_reg <= accept & pass;
    end
  end

  always @(posedge clk) begin
    sel_weight_reg <= {{(`TQV_WT_W - `TQV_PT_W) {1'b0}}, weight};
    sel_bin_reg    <= z0_offset[`TQV_Z0_RANGE_W-1:`TQV_BIN_SHIFT];
  end

  assign sel_valid  = sel_valid_reg;
  assign sel_weight = sel_weight_reg;
  assign sel_bin    = sel_bin_reg;

endmodule
