// =============================================================================
// m23_fv.sv : vertex table entry set on every release
// =============================================================================
`include "tq_defs.vh"

// tq_ctrl drives tq_vtxassoc as in tq_pfc, and every other input is free
// on every cycle.
module m23_fv (
    input logic clk,
    input logic aresetn,
    input logic presetn,

    // APB
    input logic                   psel,
    input logic                   penable,
    input logic                   pwrite,
    input logic [           11:0] paddr,
    input logic [           31:0] pwdata,
    input logic [            3:0] pstrb,
    input logic [`TQ_PPROT_W-1:0] pprot,

    // link headers and unit status
    input logic [         `TQ_NPORT-1:0] hdr_valid,
    input logic [         `TQ_NPORT-1:0] hdr_orbit,
    input logic [`TQ_NPORT*`TQ_BX_W-1:0] hdr_bx,
    input logic                          ing_evt_valid,
    input logic [         `TQ_TAG_W-1:0] ing_evt_tag,
    input logic                          ing_evt_link_err,
    input logic [                   9:0] ing_evt_drop_trk,
    input logic [                   9:0] ing_evt_drop_had,
    input logic [                   9:0] ing_evt_drop_em,
    input logic [                   9:0] ing_evt_drop_mu,
    input logic [         `TQ_NPORT-1:0] ing_stat_align_err,
    input logic [         `TQ_NPORT-1:0] ing_stat_proto_err,
    input logic [                   3:0] ing_stat_oos,
    input logic                          vtx_frz_valid,
    input logic [         `TQ_TAG_W-1:0] vtx_frz_tag,
    input logic [          `TQ_Z0_W-1:0] vtx_frz_z0,
    input logic                          vtx_frz_missing,
    input logic                          vtx_stat_late,
    input logic                          vtx_stat_unmatched,
    input logic                          vtx_stat_dup,
    input logic                          out_stat_valid,
    input logic [                   5:0] out_stat_trunc,

    // vertex link and regions from tq_link
    input logic                    s_vtx_tvalid,
    input logic [            63:0] s_vtx_tdata,
    input logic                    s_vtx_tlast,
    input logic [`TQ_CH_BUS_W-1:0] lk_ch,
    input logic [`TQ_NE_BUS_W-1:0] lk_ne
);

  // ===========================================================================
  // Design under proof
  // ===========================================================================
  logic [         31:0] prdata;
  logic                 pready;
  logic                 pslverr;
  logic                 dp_rst_n;
  logic [`TQ_CFG_W-1:0] cfg_bank0;
  logic [`TQ_CFG_W-1:0] cfg_bank1;
  logic                 ing_run;
  logic                 ing_hdr;
  logic [`TQ_TAG_W-1:0] ing_tag;
  logic [ `TQ_BX_W-1:0] ing_bx_exp;
  logic                 ing_orbit_exp;
  logic                 rb_rd;
  logic [          2:0] rb_rd_region;
  logic [`TQ_TAG_W-1:0] rb_rd_tag;
  logic                 link_start;
  logic [          2:0] link_region;
  logic [`TQ_TAG_W-1:0] link_tag;
  logic                 vtx_open;
  logic [`TQ_TAG_W-1:0] vtx_open_tag;
  logic [ `TQ_BX_W-1:0] vtx_open_bx;
  logic                 vtx_freeze;
  logic [`TQ_TAG_W-1:0] vtx_freeze_tag;
  logic                 vtx_start;
  logic [          2:0] vtx_region;
  logic [`TQ_TAG_W-1:0] vtx_tag;
  logic                 vtx_rel;
  logic [          2:0] vtx_rel_region;
  logic [`TQ_TAG_W-1:0] vtx_rel_tag;
  logic                 puppi_start;
  logic [          2:0] puppi_region;
  logic [`TQ_TAG_W-1:0] puppi_tag;
  logic                 out_start;
  logic [          2:0] out_region;
  logic [`TQ_TAG_W-1:0] out_tag;
  logic                 out_hdr_valid;
  logic [         63:0] out_hdr_word;

  tq_ctrl u_ctrl (
      .clk               (clk),
      .aresetn           (aresetn),
      .presetn           (presetn),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .hdr_valid         (hdr_valid),
      .hdr_orbit         (hdr_orbit),
      .hdr_bx            (hdr_bx),
      .ing_evt_valid     (ing_evt_valid),
      .ing_evt_tag       (ing_evt_tag),
      .ing_evt_link_err  (ing_evt_link_err),
      .ing_evt_drop_trk  (ing_evt_drop_trk),
      .ing_evt_drop_had  (ing_evt_drop_had),
      .ing_evt_drop_em   (ing_evt_drop_em),
      .ing_evt_drop_mu   (ing_evt_drop_mu),
      .ing_stat_align_err(ing_stat_align_err),
      .ing_stat_proto_err(ing_stat_proto_err),
      .ing_stat_oos      (ing_stat_oos),
      .vtx_frz_valid     (vtx_frz_valid),
      .vtx_frz_tag       (vtx_frz_tag),
      .vtx_frz_z0        (vtx_frz_z0),
      .vtx_frz_missing   (vtx_frz_missing),
      .vtx_stat_late     (vtx_stat_late),
      .vtx_stat_unmatched(vtx_stat_unmatched),
      .vtx_stat_dup      (vtx_stat_dup),
      .out_stat_valid    (out_stat_valid),
      .out_stat_trunc    (out_stat_trunc),
      .dp_rst_n          (dp_rst_n),
      .cfg_bank0         (cfg_bank0),
      .cfg_bank1         (cfg_bank1),
      .ing_run           (ing_run),
      .ing_hdr           (ing_hdr),
      .ing_tag           (ing_tag),
      .ing_bx_exp        (ing_bx_exp),
      .ing_orbit_exp     (ing_orbit_exp),
      .rb_rd             (rb_rd),
      .rb_rd_region      (rb_rd_region),
      .rb_rd_tag         (rb_rd_tag),
      .link_start        (link_start),
      .link_region       (link_region),
      .link_tag          (link_tag),
      .vtx_open          (vtx_open),
      .vtx_open_tag      (vtx_open_tag),
      .vtx_open_bx       (vtx_open_bx),
      .vtx_freeze        (vtx_freeze),
      .vtx_freeze_tag    (vtx_freeze_tag),
      .vtx_start         (vtx_start),
      .vtx_region        (vtx_region),
      .vtx_tag           (vtx_tag),
      .vtx_rel           (vtx_rel),
      .vtx_rel_region    (vtx_rel_region),
      .vtx_rel_tag       (vtx_rel_tag),
      .puppi_start       (puppi_start),
      .puppi_region      (puppi_region),
      .puppi_tag         (puppi_tag),
      .out_start         (out_start),
      .out_region        (out_region),
      .out_tag           (out_tag),
      .out_hdr_valid     (out_hdr_valid),
      .out_hdr_word      (out_hdr_word)
  );

  logic                    va_valid;
  logic [             2:0] va_region;
  logic [   `TQ_TAG_W-1:0] va_tag;
  logic [   `TQ_TAG_W-1:0] va_vtx_tag;
  logic [    `TQ_Z0_W-1:0] va_z0;
  logic                    va_vtx_missing;
  logic [`TQ_CH_BUS_W-1:0] va_ch;
  logic [`TQ_NE_BUS_W-1:0] va_ne;
  logic                    va_frz_valid;
  logic [   `TQ_TAG_W-1:0] va_frz_tag;
  logic [    `TQ_Z0_W-1:0] va_frz_z0;
  logic                    va_frz_missing;
  logic                    va_stat_late;
  logic                    va_stat_unmatched;
  logic                    va_stat_dup;

  tq_vtxassoc u_vtxassoc (
      .clk               (clk),
      .rst_n             (dp_rst_n),
      .cfg_bank0         (cfg_bank0),
      .cfg_bank1         (cfg_bank1),
      .s_vtx_tvalid      (s_vtx_tvalid),
      .s_vtx_tdata       (s_vtx_tdata),
      .s_vtx_tlast       (s_vtx_tlast),
      .vtx_open          (vtx_open),
      .vtx_open_tag      (vtx_open_tag),
      .vtx_open_bx       (vtx_open_bx),
      .vtx_freeze        (vtx_freeze),
      .vtx_freeze_tag    (vtx_freeze_tag),
      .vtx_start         (vtx_start),
      .vtx_region        (vtx_region),
      .vtx_tag           (vtx_tag),
      .vtx_rel           (vtx_rel),
      .vtx_rel_region    (vtx_rel_region),
      .vtx_rel_tag       (vtx_rel_tag),
      .lk_ch             (lk_ch),
      .lk_ne             (lk_ne),
      .va_valid          (va_valid),
      .va_region         (va_region),
      .va_tag            (va_tag),
      .va_vtx_tag        (va_vtx_tag),
      .va_z0             (va_z0),
      .va_vtx_missing    (va_vtx_missing),
      .va_ch             (va_ch),
      .va_ne             (va_ne),
      .vtx_frz_valid     (va_frz_valid),
      .vtx_frz_tag       (va_frz_tag),
      .vtx_frz_z0        (va_frz_z0),
      .vtx_frz_missing   (va_frz_missing),
      .vtx_stat_late     (va_stat_late),
      .vtx_stat_unmatched(va_stat_unmatched),
      .vtx_stat_dup      (va_stat_dup)
  );

  // ===========================================================================
  // Table entry on release
  // ===========================================================================
  // tab_valid_reg is read only through rel_known, whose uses are registered
  // on vtx_rel alone. Before the first datapath reset the product and the
  // mutant hold the same state. After it, an entry set on every release reads
  // the same in both.
  logic reset_seen_reg = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen_reg <= reset_seen_reg | ~dp_rst_n;
  end

  always_comb begin
    if (reset_seen_reg && vtx_rel) assert (u_vtxassoc.tab_valid_reg[vtx_rel_tag[0]]);
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  always_comb begin
    cover (reset_seen_reg && vtx_rel);
  end

endmodule
