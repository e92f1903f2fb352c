// =============================================================================
// tq_chain.v : tq_pvfind, tq_pfc and tq_jetmet in series
// =============================================================================
`include "tq_defs.vh"
`include "tq_jm_defs.vh"
`include "tq_pv_defs.vh"

module tq_chain #(
    parameter VTX_DEPTH = 9
) (
    input wire clk,
    input wire pv_aresetn,
    input wire pv_presetn,
    input wire aresetn,
    input wire presetn,
    input wire jm_aresetn,
    input wire jm_presetn,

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

    // vertex link source, 0 for tq_pvfind through the stages, 1 for s_vtx
    input wire        vtx_sel,
    input wire [ 3:0] vtx_stages,
    input wire        s_vtx_tvalid,
    input wire [63:0] s_vtx_tdata,
    input wire        s_vtx_tlast,

    // vertex stream of tq_pvfind
    output wire        m_vtx_tvalid,
    output wire [63:0] m_vtx_tdata,
    output wire        m_vtx_tlast,

    // vertex link of tq_pfc
    output wire        pf_vtx_tvalid,
    output wire [63:0] pf_vtx_tdata,
    output wire        pf_vtx_tlast,

    // candidate streams between tq_pfc and tq_jetmet
    output wire        m_pf0_tvalid,
    output wire [63:0] m_pf0_tdata,
    output wire        m_pf0_tlast,
    output wire        m_pf0_tuser,
    output wire        m_pf1_tvalid,
    output wire [63:0] m_pf1_tdata,
    output wire        m_pf1_tlast,
    output wire        m_pf1_tuser,
    output wire        m_pf2_tvalid,
    output wire [63:0] m_pf2_tdata,
    output wire        m_pf2_tlast,
    output wire        m_pf2_tuser,

    // jet and missing-energy stream
    output wire        jm_m_jet_tvalid,
    output wire [63:0] jm_m_jet_tdata,
    output wire        jm_m_jet_tlast,
    output wire        jm_m_jet_tuser,

    // tq_pvfind APB
    input  wire                    pv_psel,
    input  wire                    pv_penable,
    input  wire                    pv_pwrite,
    input  wire [            11:0] pv_paddr,
    input  wire [            31:0] pv_pwdata,
    input  wire [             3:0] pv_pstrb,
    input  wire [`TQV_PPROT_W-1:0] pv_pprot,
    output wire [            31:0] pv_prdata,
    output wire                    pv_pready,
    output wire                    pv_pslverr,

    // tq_pfc APB
    input  wire                   psel,
    input  wire                   penable,
    input  wire                   pwrite,
    input  wire [           11:0] paddr,
    input  wire [           31:0] pwdata,
    input  wire [            3:0] pstrb,
    input  wire [`TQ_PPROT_W-1:0] pprot,
    output wire [           31:0] prdata,
    output wire                   pready,
    output wire                   pslverr,

    // tq_jetmet APB
    input  wire                    jm_psel,
    input  wire                    jm_penable,
    input  wire                    jm_pwrite,
    input  wire [            11:0] jm_paddr,
    input  wire [            31:0] jm_pwdata,
    input  wire [             3:0] jm_pstrb,
    input  wire [`TQJ_PPROT_W-1:0] jm_pprot,
    output wire [            31:0] jm_prdata,
    output wire                    jm_pready,
    output wire                    jm_pslverr
);

  // vertex link stages
  reg     [VTX_DEPTH-1:0] vtx_valid_reg;
  reg     [VTX_DEPTH-1:0] vtx_last_reg;
  reg     [         63:0] vtx_data_reg  [0:VTX_DEPTH-1];
  reg                     tap_valid;
  reg     [         63:0] tap_data;
  reg                     tap_last;
  integer                 stage;
  integer                 tap;

  always @(posedge clk) begin
    if (!pv_aresetn) begin
      vtx_valid_reg <= {VTX_DEPTH{1'b0}};
      vtx_last_reg  <= {VTX_DEPTH{1'b0}};
      for (stage = 0; stage < VTX_DEPTH; stage = stage + 1) begin
        vtx_data_reg[stage] <= 64'd0;
      end
    end else begin
      vtx_valid_reg[0] <= m_vtx_tvalid;
      vtx_last_reg[0]  <= m_vtx_tlast;
      vtx_data_reg[0]  <= m_vtx_tdata;
      for (stage = 1; stage < VTX_DEPTH; stage = stage + 1) begin
        vtx_valid_reg[stage] <= vtx_valid_reg[stage-1];
        vtx_last_reg[stage]  <= vtx_last_reg[stage-1];
        vtx_data_reg[stage]  <= vtx_data_reg[stage-1];
      end
    end
  end

  // tap after vtx_stages stages, idle beyond the last one
  always @(*) begin
    tap_valid = 1'b0;
    tap_data  = 64'd0;
    tap_last  = 1'b0;
    if (vtx_stages == 4'd0) begin
      tap_valid = m_vtx_tvalid;
      tap_data  = m_vtx_tdata;
      tap_last  = m_vtx_tlast;
    end
    for (tap = 0; tap < VTX_DEPTH; tap = tap + 1) begin
      if ({28'd0, vtx_stages} == tap + 1) begin
        tap_valid = vtx_valid_reg[tap];
        tap_data  = vtx_data_reg[tap];
        tap_last  = vtx_last_reg[tap];
      end
    end
  end

  // vertex link of tq_pfc
  assign pf_vtx_tvalid = vtx_sel ? s_vtx_tvalid : tap_valid;
  assign pf_vtx_tdata  = vtx_sel ? s_vtx_tdata : tap_data;
  assign pf_vtx_tlast  = vtx_sel ? s_vtx_tlast : tap_last;

  tq_pvfind u_pvfind (
      .clk          (clk),
      .aresetn      (pv_aresetn),
      .presetn      (pv_presetn),
      .s_trk0_tvalid(s_trk0_tvalid),
      .s_trk0_tdata (s_trk0_tdata),
      .s_trk0_tlast (s_trk0_tlast),
      .s_trk0_tuser (s_trk0_tuser),
      .s_trk1_tvalid(s_trk1_tvalid),
      .s_trk1_tdata (s_trk1_tdata),
      .s_trk1_tlast (s_trk1_tlast),
      .s_trk1_tuser (s_trk1_tuser),
      .s_trk2_tvalid(s_trk2_tvalid),
      .s_trk2_tdata (s_trk2_tdata),
      .s_trk2_tlast (s_trk2_tlast),
      .s_trk2_tuser (s_trk2_tuser),
      .m_vtx_tvalid (m_vtx_tvalid),
      .m_vtx_tdata  (m_vtx_tdata),
      .m_vtx_tlast  (m_vtx_tlast),
      .psel         (pv_psel),
      .penable      (pv_penable),
      .pwrite       (pv_pwrite),
      .paddr        (pv_paddr),
      .pwdata       (pv_pwdata),
      .pstrb        (pv_pstrb),
      .pprot        (pv_pprot),
      .prdata       (pv_prdata),
      .pready       (pv_pready),
      .pslverr      (pv_pslverr)
  );

  tq_pfc u_pfc (
      .clk          (clk),
      .aresetn      (aresetn),
      .presetn      (presetn),
      .s_trk0_tvalid(s_trk0_tvalid),
      .s_trk0_tdata (s_trk0_tdata),
      .s_trk0_tlast (s_trk0_tlast),
      .s_trk0_tuser (s_trk0_tuser),
      .s_trk1_tvalid(s_trk1_tvalid),
      .s_trk1_tdata (s_trk1_tdata),
      .s_trk1_tlast (s_trk1_tlast),
      .s_trk1_tuser (s_trk1_tuser),
      .s_trk2_tvalid(s_trk2_tvalid),
      .s_trk2_tdata (s_trk2_tdata),
      .s_trk2_tlast (s_trk2_tlast),
      .s_trk2_tuser (s_trk2_tuser),
      .s_had0_tvalid(s_had0_tvalid),
      .s_had0_tdata (s_had0_tdata),
      .s_had0_tlast (s_had0_tlast),
      .s_had0_tuser (s_had0_tuser),
      .s_had1_tvalid(s_had1_tvalid),
      .s_had1_tdata (s_had1_tdata),
      .s_had1_tlast (s_had1_tlast),
      .s_had1_tuser (s_had1_tuser),
      .s_em0_tvalid (s_em0_tvalid),
      .s_em0_tdata  (s_em0_tdata),
      .s_em0_tlast  (s_em0_tlast),
      .s_em0_tuser  (s_em0_tuser),
      .s_em1_tvalid (s_em1_tvalid),
      .s_em1_tdata  (s_em1_tdata),
      .s_em1_tlast  (s_em1_tlast),
      .s_em1_tuser  (s_em1_tuser),
      .s_mu_tvalid  (s_mu_tvalid),
      .s_mu_tdata   (s_mu_tdata),
      .s_mu_tlast   (s_mu_tlast),
      .s_mu_tuser   (s_mu_tuser),
      .s_vtx_tvalid (pf_vtx_tvalid),
      .s_vtx_tdata  (pf_vtx_tdata),
      .s_vtx_tlast  (pf_vtx_tlast),
      .m_pf0_tvalid (m_pf0_tvalid),
      .m_pf0_tdata  (m_pf0_tdata),
      .m_pf0_tlast  (m_pf0_tlast),
      .m_pf0_tuser  (m_pf0_tuser),
      .m_pf1_tvalid (m_pf1_tvalid),
      .m_pf1_tdata  (m_pf1_tdata),
      .m_pf1_tlast  (m_pf1_tlast),
      .m_pf1_tuser  (m_pf1_tuser),
      .m_pf2_tvalid (m_pf2_tvalid),
      .m_pf2_tdata  (m_pf2_tdata),
      .m_pf2_tlast  (m_pf2_tlast),
      .m_pf2_tuser  (m_pf2_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr)
  );

  tq_jetmet u_jetmet (
      .clk         (clk),
      .aresetn     (jm_aresetn),
      .presetn     (jm_presetn),
      .s_pf0_tvalid(m_pf0_tvalid),
      .s_pf0_tdata (m_pf0_tdata),
      .s_pf0_tlast (m_pf0_tlast),
      .s_pf0_tuser (m_pf0_tuser),
      .s_pf1_tvalid(m_pf1_tvalid),
      .s_pf1_tdata (m_pf1_tdata),
      .s_pf1_tlast (m_pf1_tlast),
      .s_pf1_tuser (m_pf1_tuser),
      .s_pf2_tvalid(m_pf2_tvalid),
      .s_pf2_tdata (m_pf2_tdata),
      .s_pf2_tlast (m_pf2_tlast),
      .s_pf2_tuser (m_pf2_tuser),
      .m_jet_tvalid(jm_m_jet_tvalid),
      .m_jet_tdata (jm_m_jet_tdata),
      .m_jet_tlast (jm_m_jet_tlast),
      .m_jet_tuser (jm_m_jet_tuser),
      .psel        (jm_psel),
      .penable     (jm_penable),
      .pwrite      (jm_pwrite),
      .paddr       (jm_paddr),
      .pwdata      (jm_pwdata),
      .pstrb       (jm_pstrb),
      .pprot       (jm_pprot),
      .prdata      (jm_prdata),
      .pready      (jm_pready),
      .pslverr     (jm_pslverr)
  );
endmodule
