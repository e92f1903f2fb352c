// =============================================================================
// tq_ingress_port.v : one object link, framing check and decode
// =============================================================================
`include "tq_defs.vh"

module tq_ingress_port (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_tvalid,
    // header and object fields only, the rest of the word is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           63:0] s_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   s_tlast,
    input  wire                   s_tuser,
    input  wire                   frame_start,
    input  wire                   frame_body,
    input  wire                   frame_last,
    input  wire [   `TQ_BX_W-1:0] bx_exp,
    input  wire                   orbit_exp,
    input  wire [ `TQ_GPHI_W-1:0] phi_ctr,
    output wire                   hdr_valid,
    output wire                   hdr_orbit,
    output wire [   `TQ_BX_W-1:0] hdr_bx,
    output wire                   align_err,
    output wire                   proto_err,
    output wire                   obj_valid,
    output wire [   `TQ_PT_W-1:0] obj_pt,
    output wire [   `TQ_Z0_W-1:0] obj_z0,
    output wire [2*`TQ_LOC_W-1:0] obj_leta,
    output wire [3*`TQ_LOC_W-1:0] obj_lphi,
    output wire [            1:0] obj_eta_member,
    output wire [            2:0] obj_phi_member,
    output wire [            1:0] obj_eta_core,
    output wire [            2:0] obj_phi_core
);

  // object fields are packed from bit 0
  localparam WORD_W = `TQ_PT_W + `TQ_GETA_W + `TQ_GPHI_W + `TQ_Z0_W;
  localparam ETA_X_W = `TQ_GETA_W + 1;
  localparam PHI_X_W = `TQ_GPHI_W + 1;

  localparam LINK_W = 2;
  localparam [LINK_W-1:0] LINK_DROP = 2'd0;
  localparam [LINK_W-1:0] LINK_OPEN = 2'd1;
  localparam [LINK_W-1:0] LINK_CLOSED = 2'd2;

  // ===========================================================================
  // Input register
  // ===========================================================================
  reg              in_valid_reg;
  reg              in_last_reg;
  reg              in_user_reg;
  reg [WORD_W-1:0] in_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_tvalid;
    end
  end

  always @(posedge clk) begin
    in_last_reg <= s_tlast;
    in_user_reg <= s_tuser;
    in_data_reg <= s_tdata[WORD_W-1:0];
  end

  assign hdr_valid = in_valid_reg & in_user_reg;
  assign hdr_orbit = in_data_reg[`TQ_HDR_ORBIT];
  assign hdr_bx    = in_data_reg[`TQ_HDR_BX];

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
  reg               obj_valid_reg;
  wire              obj_beat;

  assign obj_beat = in_valid_reg & ~in_user_reg;

  always @* begin
    link_next  = LINK_DROP;
    accept     = 1'b0;
    proto_next = 1'b0;
    align_next = 1'b0;
    if (frame_start) begin
      if (hdr_valid) begin
        link_next  = in_last_reg ? LINK_CLOSED : LINK_OPEN;
        align_next = (hdr_bx != bx_exp) | (hdr_orbit != orbit_exp);
      end else begin
        proto_next = 1'b1;
      end
    end else if (frame_body) begin
      link_next = link_reg;
      if (hdr_valid) begin
        proto_next = (link_reg != LINK_DROP);
        link_next  = LINK_DROP;
      end else if (obj_beat) begin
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
      obj_valid_reg <= 1'b0;
    end else begin
      link_reg      <= link_next;
      align_err_reg <= align_next;
      proto_err_reg <= proto_next;
      obj_valid_reg <= accept;
    end
  end

  assign align_err = align_err_reg;
  assign proto_err = proto_err_reg;
  assign obj_valid = obj_valid_reg;

  // ===========================================================================
  // Decode and region coordinates
  // ===========================================================================
  localparam signed [ETA_X_W-1:0] ETA_CTR0 = `TQ_ETA_CTR0;
  localparam signed [ETA_X_W-1:0] ETA_CTR1 = `TQ_ETA_CTR1;
  localparam signed [ETA_X_W-1:0] ETA_EXT = `TQ_EXT_HALF_ETA;
  localparam signed [ETA_X_W-1:0] ETA_CORE = `TQ_CORE_HALF_ETA;
  localparam signed [PHI_X_W-1:0] PHI_OFS0 = `TQ_PHI_OFS0;
  localparam signed [PHI_X_W-1:0] PHI_OFS1 = `TQ_PHI_OFS1;
  localparam signed [PHI_X_W-1:0] PHI_OFS2 = `TQ_PHI_OFS2;
  localparam signed [PHI_X_W-1:0] PHI_EXT = `TQ_EXT_HALF_PHI;
  localparam signed [PHI_X_W-1:0] PHI_CORE = `TQ_CORE_HALF_PHI;
  localparam signed [PHI_X_W-1:0] PHI_HALF = `TQ_PHI_HALF;
  localparam signed [PHI_X_W-1:0] PHI_PERIOD = `TQ_PHI_PERIOD;

  wire        [ `TQ_GETA_W-1:0] eta_field;
  wire        [ `TQ_GPHI_W-1:0] phi_field;
  wire signed [    ETA_X_W-1:0] eta;
  wire signed [    PHI_X_W-1:0] phi_diff;
  reg signed  [    PHI_X_W-1:0] phi_sector;
  wire signed [    ETA_X_W-1:0] leta0;
  wire signed [    ETA_X_W-1:0] leta1;
  wire signed [    PHI_X_W-1:0] lphi0;
  wire signed [    PHI_X_W-1:0] lphi1;
  wire signed [    PHI_X_W-1:0] lphi2;
  reg         [   `TQ_PT_W-1:0] obj_pt_reg;
  reg         [   `TQ_Z0_W-1:0] obj_z0_reg;
  reg         [2*`TQ_LOC_W-1:0] obj_leta_reg;
  reg         [3*`TQ_LOC_W-1:0] obj_lphi_reg;
  reg         [            1:0] obj_eta_member_reg;
  reg         [            2:0] obj_phi_member_reg;
  reg         [            1:0] obj_eta_core_reg;
  reg         [            2:0] obj_phi_core_reg;

  assign eta_field = in_data_reg[`TQ_OBJ_ETA];
  assign phi_field = in_data_reg[`TQ_OBJ_PHI];
  assign eta = {eta_field[`TQ_GETA_W-1], eta_field};
  assign phi_diff = {phi_field[`TQ_GPHI_W-1], phi_field} - {phi_ctr[`TQ_GPHI_W-1], phi_ctr};

  // One correction covers every pair of 11-bit phi values.
  always @* begin
    if (phi_diff >= PHI_HALF) phi_sector = phi_diff - PHI_PERIOD;
    else if (phi_diff < -PHI_HALF) phi_sector = phi_diff + PHI_PERIOD;
    else phi_sector = phi_diff;
  end

  assign leta0 = eta - ETA_CTR0;
  assign leta1 = eta - ETA_CTR1;
  assign lphi0 = phi_sector - PHI_OFS0;
  assign lphi1 = phi_sector - PHI_OFS1;
  assign lphi2 = phi_sector - PHI_OFS2;

  always @(posedge clk) begin
    obj_pt_reg            <= in_data_reg[`TQ_OBJ_PT];
    obj_z0_reg            <= in_data_reg[`TQ_OBJ_Z0];
    obj_leta_reg          <= {leta1[`TQ_LOC_W-1:0], leta0[`TQ_LOC_W-1:0]};
    obj_lphi_reg          <= {lphi2[`TQ_LOC_W-1:0], lphi1[`TQ_LOC_W-1:0], lphi0[`TQ_LOC_W-1:0]};
    obj_eta_member_reg[0] <= (leta0 >= -ETA_EXT) && (leta0 < ETA_EXT);
    obj_eta_member_reg[1] <= (leta1 >= -ETA_EXT) && (leta1 < ETA_EXT);
    obj_eta_core_reg[0]   <= (leta0 >= -ETA_CORE) && (leta0 < ETA_CORE);
    obj_eta_core_reg[1]   <= (leta1 >= -ETA_CORE) && (leta1 < ETA_CORE);
    obj_phi_member_reg[0] <= (lphi0 >= -PHI_EXT) && (lphi0 < PHI_EXT);
    obj_phi_member_reg[1] <= (lphi1 >= -PHI_EXT) && (lphi1 < PHI_EXT);
    obj_phi_member_reg[2] <= (lphi2 >= -PHI_EXT) && (lphi2 < PHI_EXT);
    obj_phi_core_reg[0]   <= (lphi0 >= -PHI_CORE) && (lphi0 < PHI_CORE);
    obj_phi_core_reg[1]   <= (lphi1 >= -PHI_CORE) && (lphi1 < PHI_CORE);
    obj_phi_core_reg[2]   <= (lphi2 >= -PHI_CORE) && (lphi2 < PHI_CORE);
  end

  assign obj_pt         = obj_pt_reg;
  assign obj_z0         = obj_z0_reg;
  assign obj_leta       = obj_leta_reg;
  assign obj_lphi       = obj_lphi_reg;
  assign obj_eta_member = obj_eta_member_reg;
  assign obj_phi_member = obj_phi_member_reg;
  assign obj_eta_core   = obj_eta_core_reg;
  assign obj_phi_core   = obj_phi_core_reg;

endmodule
