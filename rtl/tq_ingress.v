// =============================================================================
// tq_ingress.v : object link framing, region routing and lanes
// =============================================================================
`include "tq_defs.vh"

module tq_ingress (
    input wire clk,
    input wire rst_n,

    // object links
    input wire        s_trk0_tvalid,
    input wire [63:0] s_trk0_tdata,
    input wire        s_trk0_tlast,
    input wire        s_trk0_tuser,
    input wire        s_trk1_tvalid,
    input wire [63:0] s_trk1_tdata,
    input wire        s_trk1_tlast,
    input wire        s_trk1_tuser,
    input wire        s_trk2_tvalid,
    input wire [63:0] s_trk2_tdata,
    input wire        s_trk2_tlast,
    input wire        s_trk2_tuser,
    input wire        s_had0_tvalid,
    input wire [63:0] s_had0_tdata,
    input wire        s_had0_tlast,
    input wire        s_had0_tuser,
    input wire        s_had1_tvalid,
    input wire [63:0] s_had1_tdata,
    input wire        s_had1_tlast,
    input wire        s_had1_tuser,
    input wire        s_em0_tvalid,
    input wire [63:0] s_em0_tdata,
    input wire        s_em0_tlast,
    input wire        s_em0_tuser,
    input wire        s_em1_tvalid,
    input wire [63:0] s_em1_tdata,
    input wire        s_em1_tlast,
    input wire        s_em1_tuser,
    input wire        s_mu_tvalid,
    input wire [63:0] s_mu_tdata,
    input wire        s_mu_tlast,
    input wire        s_mu_tuser,

    // configuration and frame control; only the sector phi centre is used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`TQ_CFG_W-1:0] cfg_bank0,
    input wire [`TQ_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                 ing_run,
    input wire                 ing_hdr,
    input wire [`TQ_TAG_W-1:0] ing_tag,
    input wire [ `TQ_BX_W-1:0] ing_bx_exp,
    input wire                 ing_orbit_exp,

    // headers to tq_ctrl
    output wire [         `TQ_NPORT-1:0] hdr_valid,
    output wire [         `TQ_NPORT-1:0] hdr_orbit,
    output wire [`TQ_NPORT*`TQ_BX_W-1:0] hdr_bx,

    // lanes to tq_regbuf
    output wire                                        lane_sof,
    output wire [                       `TQ_TAG_W-1:0] lane_tag,
    output wire [`TQ_NREG*`TQ_NTRK_LINK*`TQ_TRK_W-1:0] lane_trk,
    output wire [          `TQ_NREG*`TQ_NTRK_LINK-1:0] lane_trk_valid,
    output wire [ `TQ_NREG*`TQ_NHAD_LINK*`TQ_CL_W-1:0] lane_had,
    output wire [          `TQ_NREG*`TQ_NHAD_LINK-1:0] lane_had_valid,
    output wire [  `TQ_NREG*`TQ_NEM_LINK*`TQ_CL_W-1:0] lane_em,
    output wire [           `TQ_NREG*`TQ_NEM_LINK-1:0] lane_em_valid,
    output wire [  `TQ_NREG*`TQ_NMU_LINK*`TQ_CL_W-1:0] lane_mu,
    output wire [           `TQ_NREG*`TQ_NMU_LINK-1:0] lane_mu_valid,

    // event and error status
    output wire                  ing_evt_valid,
    output wire [ `TQ_TAG_W-1:0] ing_evt_tag,
    output wire                  ing_evt_link_err,
    output wire [`TQ_DROP_W-1:0] ing_evt_drop_trk,
    output wire [`TQ_DROP_W-1:0] ing_evt_drop_had,
    output wire [`TQ_DROP_W-1:0] ing_evt_drop_em,
    output wire [`TQ_DROP_W-1:0] ing_evt_drop_mu,
    output wire [ `TQ_NPORT-1:0] ing_stat_align_err,
    output wire [ `TQ_NPORT-1:0] ing_stat_proto_err,
    output wire [ `TQ_OOS_W-1:0] ing_stat_oos
);

  localparam NPORT = `TQ_NPORT;
  localparam POS_W = 6;
  localparam [POS_W-1:0] POS_LAST = `TQ_FRAME - 1;
  // 47 object beats of 3 links into one region fit in 8 bits
  localparam ROUTED_W = 8;
  localparam DROP_W = `TQ_DROP_W;
  localparam OOS_W = `TQ_OOS_W;
  localparam [ROUTED_W-1:0] CAP_TRK = `TQ_NTRK;
  localparam [ROUTED_W-1:0] CAP_HAD = `TQ_NHAD;
  localparam [ROUTED_W-1:0] CAP_EM = `TQ_NEM;
  localparam [ROUTED_W-1:0] CAP_MU = `TQ_NMU;

  // first port of each type
  localparam TRK_PORT = `TQ_PORT_TRK0;
  localparam HAD_PORT = `TQ_PORT_HAD0;
  localparam EM_PORT = `TQ_PORT_EM0;
  localparam MU_PORT = `TQ_PORT_MU;

  // ===========================================================================
  // Frame position
  // ===========================================================================
  reg  [     POS_W-1:0] pos_reg;
  reg                   frame_active_reg;
  reg  [ `TQ_TAG_W-1:0] frame_tag_reg;
  wire [`TQ_GPHI_W-1:0] phi_ctr;
  wire                  frame_start;
  wire                  frame_body;
  wire                  frame_last;
  wire [ `TQ_TAG_W-1:0] stage1_tag;

  assign frame_start = ing_run & ing_hdr;
  assign frame_body  = ing_run & ~ing_hdr & frame_active_reg;
  assign frame_last  = frame_body & (pos_reg == POS_LAST);
  assign stage1_tag  = frame_start ? ing_tag : frame_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pos_reg          <= {POS_W{1'b0}};
      frame_active_reg <= 1'b0;
    end else begin
      frame_active_reg <= frame_start | (frame_body & ~frame_last);
      if (frame_start) begin
        pos_reg <= {{POS_W - 1{1'b0}}, 1'b1};
      end else if (frame_body) begin
        pos_reg <= pos_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (frame_start) begin
      frame_tag_reg <= ing_tag;
    end
  end

  // The snapshot bank of a new epoch is written on the ing_hdr cycle, so the
  // centre is selected from the bank from the next cycle on, when the first
  // object of the frame is decoded.
  assign phi_ctr = frame_tag_reg[`TQ_TAG_EPOCH] ? cfg_bank1[`TQ_CFG_PHI_CTR] :
      cfg_bank0[`TQ_CFG_PHI_CTR];

  // ===========================================================================
  // Links
  // ===========================================================================
  wire [            NPORT-1:0] port_tvalid;
  wire [         NPORT*64-1:0] port_tdata;
  wire [            NPORT-1:0] port_tlast;
  wire [            NPORT-1:0] port_tuser;

  wire [            NPORT-1:0] obj_valid;
  wire [   NPORT*`TQ_PT_W-1:0] obj_pt;
  // z0 is decoded on every link but only tracks carry it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   NPORT*`TQ_Z0_W-1:0] obj_z0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NPORT*2*`TQ_LOC_W-1:0] obj_leta;
  wire [NPORT*3*`TQ_LOC_W-1:0] obj_lphi;
  wire [          NPORT*2-1:0] obj_eta_member;
  wire [          NPORT*3-1:0] obj_phi_member;
  wire [          NPORT*2-1:0] obj_eta_core;
  wire [          NPORT*3-1:0] obj_phi_core;

  assign port_tvalid = {
    s_mu_tvalid,
    s_em1_tvalid,
    s_em0_tvalid,
    s_had1_tvalid,
    s_had0_tvalid,
    s_trk2_tvalid,
    s_trk1_tvalid,
    s_trk0_tvalid
  };
  assign port_tdata = {
    s_mu_tdata,
    s_em1_tdata,
    s_em0_tdata,
    s_had1_tdata,
    s_had0_tdata,
    s_trk2_tdata,
    s_trk1_tdata,
    s_trk0_tdata
  };
  assign port_tlast = {
    s_mu_tlast,
    s_em1_tlast,
    s_em0_tlast,
    s_had1_tlast,
    s_had0_tlast,
    s_trk2_tlast,
    s_trk1_tlast,
    s_trk0_tlast
  };
  assign port_tuser = {
    s_mu_tuser,
    s_em1_tuser,
    s_em0_tuser,
    s_had1_tuser,
    s_had0_tuser,
    s_trk2_tuser,
    s_trk1_tuser,
    s_trk0_tuser
  };

  genvar p;
  generate
    for (p = 0; p < NPORT; p = p + 1) begin : g_port
      tq_ingress_port u_port (
          .clk           (clk),
          .rst_n         (rst_n),
          .s_tvalid      (port_tvalid[p]),
          .s_tdata       (port_tdata[p*64+:64]),
          .s_tlast       (port_tlast[p]),
          .s_tuser       (port_tuser[p]),
          .frame_start   (frame_start),
          .frame_body    (frame_body),
          .frame_last    (frame_last),
          .bx_exp        (ing_bx_exp),
          .orbit_exp     (ing_orbit_exp),
          .phi_ctr       (phi_ctr),
          .hdr_valid     (hdr_valid[p]),
          .hdr_orbit     (hdr_orbit[p]),
          .hdr_bx        (hdr_bx[p*`TQ_BX_W+:`TQ_BX_W]),
          .align_err     (ing_stat_align_err[p]),
          .proto_err     (ing_stat_proto_err[p]),
          .obj_valid     (obj_valid[p]),
          .obj_pt        (obj_pt[p*`TQ_PT_W+:`TQ_PT_W]),
          .obj_z0        (obj_z0[p*`TQ_Z0_W+:`TQ_Z0_W]),
          .obj_leta      (obj_leta[p*2*`TQ_LOC_W+:2*`TQ_LOC_W]),
          .obj_lphi      (obj_lphi[p*3*`TQ_LOC_W+:3*`TQ_LOC_W]),
          .obj_eta_member(obj_eta_member[p*2+:2]),
          .obj_phi_member(obj_phi_member[p*3+:3]),
          .obj_eta_core  (obj_eta_core[p*2+:2]),
          .obj_phi_core  (obj_phi_core[p*3+:3])
      );
    end
  endgenerate

  // ===========================================================================
  // Stage 2 frame markers
  // ===========================================================================
  reg                 stage2_sof_reg;
  reg                 stage2_eof_reg;
  reg [`TQ_TAG_W-1:0] stage2_tag_reg;
  reg                 lane_sof_reg;
  reg [`TQ_TAG_W-1:0] lane_tag_reg;
  reg                 lane_eof_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage2_sof_reg <= 1'b0;
      stage2_eof_reg <= 1'b0;
      lane_sof_reg   <= 1'b0;
      lane_eof_reg   <= 1'b0;
    end else begin
      stage2_sof_reg <= frame_start;
      stage2_eof_reg <= frame_last;
      lane_sof_reg   <= stage2_sof_reg;
      lane_eof_reg   <= stage2_eof_reg;
    end
  end

  always @(posedge clk) begin
    stage2_tag_reg <= stage1_tag;
    lane_tag_reg   <= stage2_tag_reg;
  end

  assign lane_sof = lane_sof_reg;
  assign lane_tag = lane_tag_reg;

  // ===========================================================================
  // Routing and lane sort
  // ===========================================================================
  // object k of region r, from port base + k, for eta row r / 3 and column r % 3
  wire [`TQ_NREG*`TQ_NTRK_LINK*`TQ_TRK_W-1:0] route_trk;
  wire [          `TQ_NREG*`TQ_NTRK_LINK-1:0] route_trk_valid;
  wire [ `TQ_NREG*`TQ_NHAD_LINK*`TQ_CL_W-1:0] route_had;
  wire [          `TQ_NREG*`TQ_NHAD_LINK-1:0] route_had_valid;
  wire [  `TQ_NREG*`TQ_NEM_LINK*`TQ_CL_W-1:0] route_em;
  wire [           `TQ_NREG*`TQ_NEM_LINK-1:0] route_em_valid;
  wire [  `TQ_NREG*`TQ_NMU_LINK*`TQ_CL_W-1:0] route_mu;
  wire [           `TQ_NREG*`TQ_NMU_LINK-1:0] route_mu_valid;
  wire [                           NPORT-1:0] obj_inside;

  genvar r;
  genvar k;
  generate
    for (p = 0; p < NPORT; p = p + 1) begin : g_inside
      assign obj_inside[p] = (|obj_eta_member[p*2+:2]) & (|obj_phi_member[p*3+:3]);
    end

    for (r = 0; r < `TQ_NREG; r = r + 1) begin : g_region
      localparam ROW = r / 3;
      localparam COL = r % 3;

      for (k = 0; k < `TQ_NTRK_LINK; k = k + 1) begin : g_trk
        localparam P = TRK_PORT + k;
        assign route_trk_valid[r*`TQ_NTRK_LINK+k] = obj_valid[P] &
            obj_eta_member[P*2+ROW] & obj_phi_member[P*3+COL];
        assign route_trk[(r*`TQ_NTRK_LINK+k)*`TQ_TRK_W+:`TQ_TRK_W] = {
          obj_eta_core[P*2+ROW] & obj_phi_core[P*3+COL],
          obj_z0[P*`TQ_Z0_W+:`TQ_Z0_W],
          obj_lphi[(P*3+COL)*`TQ_LOC_W+:`TQ_LOC_W],
          obj_leta[(P*2+ROW)*`TQ_LOC_W+:`TQ_LOC_W],
          obj_pt[P*`TQ_PT_W+:`TQ_PT_W]
        };
      end

      for (k = 0; k < `TQ_NHAD_LINK; k = k + 1) begin : g_had
        localparam P = HAD_PORT + k;
        assign route_had_valid[r*`TQ_NHAD_LINK+k] = obj_valid[P] &
            obj_eta_member[P*2+ROW] & obj_phi_member[P*3+COL];
        assign route_had[(r*`TQ_NHAD_LINK+k)*`TQ_CL_W+:`TQ_CL_W] = {
          obj_eta_core[P*2+ROW] & obj_phi_core[P*3+COL],
          obj_lphi[(P*3+COL)*`TQ_LOC_W+:`TQ_LOC_W],
          obj_leta[(P*2+ROW)*`TQ_LOC_W+:`TQ_LOC_W],
          obj_pt[P*`TQ_PT_W+:`TQ_PT_W]
        };
      end

      for (k = 0; k < `TQ_NEM_LINK; k = k + 1) begin : g_em
        localparam P = EM_PORT + k;
        assign route_em_valid[r*`TQ_NEM_LINK+k] = obj_valid[P] &
            obj_eta_member[P*2+ROW] & obj_phi_member[P*3+COL];
        assign route_em[(r*`TQ_NEM_LINK+k)*`TQ_CL_W+:`TQ_CL_W] = {
          obj_eta_core[P*2+ROW] & obj_phi_core[P*3+COL],
          obj_lphi[(P*3+COL)*`TQ_LOC_W+:`TQ_LOC_W],
          obj_leta[(P*2+ROW)*`TQ_LOC_W+:`TQ_LOC_W],
          obj_pt[P*`TQ_PT_W+:`TQ_PT_W]
        };
      end

      for (k = 0; k < `TQ_NMU_LINK; k = k + 1) begin : g_mu
        localparam P = MU_PORT + k;
        assign route_mu_valid[r*`TQ_NMU_LINK+k] = obj_valid[P] &
            obj_eta_member[P*2+ROW] & obj_phi_member[P*3+COL];
        assign route_mu[(r*`TQ_NMU_LINK+k)*`TQ_CL_W+:`TQ_CL_W] = {
          obj_eta_core[P*2+ROW] & obj_phi_core[P*3+COL],
          obj_lphi[(P*3+COL)*`TQ_LOC_W+:`TQ_LOC_W],
          obj_leta[(P*2+ROW)*`TQ_LOC_W+:`TQ_LOC_W],
          obj_pt[P*`TQ_PT_W+:`TQ_PT_W]
        };
      end

      tq_lane_sort #(
          .LANES(`TQ_NTRK_LINK),
          .WIDTH(`TQ_TRK_W)
      ) u_sort_trk (
          .clk       (clk),
          .rst_n     (rst_n),
          .item      (route_trk[r*`TQ_NTRK_LINK*`TQ_TRK_W+:`TQ_NTRK_LINK*`TQ_TRK_W]),
          .item_valid(route_trk_valid[r*`TQ_NTRK_LINK+:`TQ_NTRK_LINK]),
          .lane      (lane_trk[r*`TQ_NTRK_LINK*`TQ_TRK_W+:`TQ_NTRK_LINK*`TQ_TRK_W]),
          .lane_valid(lane_trk_valid[r*`TQ_NTRK_LINK+:`TQ_NTRK_LINK])
      );

      tq_lane_sort #(
          .LANES(`TQ_NHAD_LINK),
          .WIDTH(`TQ_CL_W)
      ) u_sort_had (
          .clk       (clk),
          .rst_n     (rst_n),
          .item      (route_had[r*`TQ_NHAD_LINK*`TQ_CL_W+:`TQ_NHAD_LINK*`TQ_CL_W]),
          .item_valid(route_had_valid[r*`TQ_NHAD_LINK+:`TQ_NHAD_LINK]),
          .lane      (lane_had[r*`TQ_NHAD_LINK*`TQ_CL_W+:`TQ_NHAD_LINK*`TQ_CL_W]),
          .lane_valid(lane_had_valid[r*`TQ_NHAD_LINK+:`TQ_NHAD_LINK])
      );

      tq_lane_sort #(
          .LANES(`TQ_NEM_LINK),
          .WIDTH(`TQ_CL_W)
      ) u_sort_em (
          .clk       (clk),
          .rst_n     (rst_n),
          .item      (route_em[r*`TQ_NEM_LINK*`TQ_CL_W+:`TQ_NEM_LINK*`TQ_CL_W]),
          .item_valid(route_em_valid[r*`TQ_NEM_LINK+:`TQ_NEM_LINK]),
          .lane      (lane_em[r*`TQ_NEM_LINK*`TQ_CL_W+:`TQ_NEM_LINK*`TQ_CL_W]),
          .lane_valid(lane_em_valid[r*`TQ_NEM_LINK+:`TQ_NEM_LINK])
      );

      tq_lane_sort #(
          .LANES(`TQ_NMU_LINK),
          .WIDTH(`TQ_CL_W)
      ) u_sort_mu (
          .clk       (clk),
          .rst_n     (rst_n),
          .item      (route_mu[r*`TQ_NMU_LINK*`TQ_CL_W+:`TQ_NMU_LINK*`TQ_CL_W]),
          .item_valid(route_mu_valid[r*`TQ_NMU_LINK+:`TQ_NMU_LINK]),
          .lane      (lane_mu[r*`TQ_NMU_LINK*`TQ_CL_W+:`TQ_NMU_LINK*`TQ_CL_W]),
          .lane_valid(lane_mu_valid[r*`TQ_NMU_LINK+:`TQ_NMU_LINK])
      );
    end
  endgenerate

  // ===========================================================================
  // Out-of-sector count
  // ===========================================================================
  reg     [OOS_W-1:0] oos_next;
  reg     [OOS_W-1:0] oos_reg;
  integer             port;

  always @* begin
    oos_next = {OOS_W{1'b0}};
    for (port = 0; port < NPORT; port = port + 1) begin
      oos_next = oos_next + {{OOS_W - 1{1'b0}}, obj_valid[port] & ~obj_inside[port]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      oos_reg <= {OOS_W{1'b0}};
    end else begin
      oos_reg <= oos_next;
    end
  end

  assign ing_stat_oos = oos_reg;

  // ===========================================================================
  // Routed counts and link error per event
  // ===========================================================================
  // Counts run on stage 2, so they hold the whole event on the cycle its last
  // beat reaches the lanes and restart on the next event's header cycle.
  // lane valids of every type widened to the track lane count
  localparam COUNT_W = `TQ_NREG * `TQ_NTRK_LINK;

  wire [COUNT_W-1:0] count_trk;
  wire [COUNT_W-1:0] count_had;
  wire [COUNT_W-1:0] count_em;
  wire [COUNT_W-1:0] count_mu;

  assign count_trk = route_trk_valid;

  generate
    for (r = 0; r < `TQ_NREG; r = r + 1) begin : g_count
      for (k = 0; k < `TQ_NTRK_LINK; k = k + 1) begin : g_lane
        if (k < `TQ_NHAD_LINK) begin : g_had
          assign count_had[r*`TQ_NTRK_LINK+k] = route_had_valid[r*`TQ_NHAD_LINK+k];
        end else begin : g_had_none
          assign count_had[r*`TQ_NTRK_LINK+k] = 1'b0;
        end
        if (k < `TQ_NEM_LINK) begin : g_em
          assign count_em[r*`TQ_NTRK_LINK+k] = route_em_valid[r*`TQ_NEM_LINK+k];
        end else begin : g_em_none
          assign count_em[r*`TQ_NTRK_LINK+k] = 1'b0;
        end
        if (k < `TQ_NMU_LINK) begin : g_mu
          assign count_mu[r*`TQ_NTRK_LINK+k] = route_mu_valid[r*`TQ_NMU_LINK+k];
        end else begin : g_mu_none
          assign count_mu[r*`TQ_NTRK_LINK+k] = 1'b0;
        end
      end
    end
  endgenerate

  reg [`TQ_NREG*ROUTED_W-1:0] routed_trk_reg;
  reg [`TQ_NREG*ROUTED_W-1:0] routed_had_reg;
  reg [`TQ_NREG*ROUTED_W-1:0] routed_em_reg;
  reg [`TQ_NREG*ROUTED_W-1:0] routed_mu_reg;
  reg                         link_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      routed_trk_reg <= {`TQ_NREG * ROUTED_W{1'b0}};
      routed_had_reg <= {`TQ_NREG * ROUTED_W{1'b0}};
      routed_em_reg  <= {`TQ_NREG * ROUTED_W{1'b0}};
      routed_mu_reg  <= {`TQ_NREG * ROUTED_W{1'b0}};
      link_err_reg   <= 1'b0;
    end else begin
      routed_trk_reg <= routed_next(routed_trk_reg, stage2_sof_reg, count_trk);
      routed_had_reg <= routed_next(routed_had_reg, stage2_sof_reg, count_had);
      routed_em_reg  <= routed_next(routed_em_reg, stage2_sof_reg, count_em);
      routed_mu_reg  <= routed_next(routed_mu_reg, stage2_sof_reg, count_mu);
      link_err_reg   <= (link_err_reg & ~stage2_sof_reg) | (|ing_stat_proto_err);
    end
  end

  // ===========================================================================
  // Event status
  // ===========================================================================
  reg                 evt_valid_reg;
  reg [`TQ_TAG_W-1:0] evt_tag_reg;
  reg                 evt_link_err_reg;
  reg [   DROP_W-1:0] evt_drop_trk_reg;
  reg [   DROP_W-1:0] evt_drop_had_reg;
  reg [   DROP_W-1:0] evt_drop_em_reg;
  reg [   DROP_W-1:0] evt_drop_mu_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_valid_reg <= 1'b0;
    end else begin
      evt_valid_reg <= lane_eof_reg;
    end
  end

  always @(posedge clk) begin
    if (lane_eof_reg) begin
      evt_tag_reg      <= lane_tag_reg;
      evt_link_err_reg <= link_err_reg;
      evt_drop_trk_reg <= drops(routed_trk_reg, CAP_TRK);
      evt_drop_had_reg <= drops(routed_had_reg, CAP_HAD);
      evt_drop_em_reg  <= drops(routed_em_reg, CAP_EM);
      evt_drop_mu_reg  <= drops(routed_mu_reg, CAP_MU);
    end
  end

  assign ing_evt_valid    = evt_valid_reg;
  assign ing_evt_tag      = evt_tag_reg;
  assign ing_evt_link_err = evt_link_err_reg;
  assign ing_evt_drop_trk = evt_drop_trk_reg;
  assign ing_evt_drop_had = evt_drop_had_reg;
  assign ing_evt_drop_em  = evt_drop_em_reg;
  assign ing_evt_drop_mu  = evt_drop_mu_reg;

  // ===========================================================================
  // Count functions
  // ===========================================================================
  function automatic [`TQ_NREG*ROUTED_W-1:0] routed_next;
    input [`TQ_NREG*ROUTED_W-1:0] count;
    input restart;
    input [`TQ_NREG*`TQ_NTRK_LINK-1:0] valid;
    integer region;
    integer lane;
    reg [ROUTED_W-1:0] sum;
    begin
      routed_next = {`TQ_NREG * ROUTED_W{1'b0}};
      for (region = 0; region < `TQ_NREG; region = region + 1) begin
        sum = restart ? {ROUTED_W{1'b0}} : count[region*ROUTED_W+:ROUTED_W];
        for (lane = 0; lane < `TQ_NTRK_LINK; lane = lane + 1) begin
          sum = sum + {{ROUTED_W - 1{1'b0}}, valid[region*`TQ_NTRK_LINK+lane]};
        end
        routed_next[region*ROUTED_W+:ROUTED_W] = sum;
      end
    end
  endfunction

  function automatic [DROP_W-1:0] drops;
    input [`TQ_NREG*ROUTED_W-1:0] count;
    input [ROUTED_W-1:0] capacity;
    integer region;
    reg [ROUTED_W-1:0] routed;
    begin
      drops = {DROP_W{1'b0}};
      for (region = 0; region < `TQ_NREG; region = region + 1) begin
        routed = count[region*ROUTED_W+:ROUTED_W];
        if (routed > capacity) begin
          drops = drops + {{DROP_W - ROUTED_W{1'b0}}, routed - capacity};
        end
      end
    end
  endfunction

endmodule
