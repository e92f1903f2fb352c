// =============================================================================
// tq_pfc_chk.sv : top-level frame, schedule and epoch checker
// =============================================================================
`include "tq_defs.vh"

module tq_pfc_chk (
    input wire clk,
    input wire aresetn,
    input wire dp_rst_n,

    input wire        m_pf0_tvalid,
    input wire [63:0] m_pf0_tdata,
    input wire        m_pf0_tlast,
    input wire        m_pf0_tuser,
    input wire        m_pf1_tvalid,
    input wire [63:0] m_pf1_tdata,
    input wire        m_pf1_tlast,
    input wire        m_pf1_tuser,
    input wire        m_pf2_tvalid,
    input wire [63:0] m_pf2_tdata,
    input wire        m_pf2_tlast,
    input wire        m_pf2_tuser,

    input wire                 ing_hdr,
    input wire [`TQ_TAG_W-1:0] ing_tag,
    input wire                 ing_evt_valid,
    input wire [`TQ_TAG_W-1:0] ing_evt_tag,
    input wire                 lane_sof,
    input wire [`TQ_TAG_W-1:0] lane_tag,

    input wire                 rb_rd,
    input wire [          2:0] rb_rd_region,
    input wire [`TQ_TAG_W-1:0] rb_rd_tag,
    input wire                 rb_valid,
    input wire [          2:0] rb_region,
    input wire [`TQ_TAG_W-1:0] rb_tag,

    input wire                 link_start,
    input wire [          2:0] link_region,
    input wire [`TQ_TAG_W-1:0] link_tag,
    input wire                 lk_valid,
    input wire [          2:0] lk_region,
    input wire [`TQ_TAG_W-1:0] lk_tag,

    input wire                 vtx_open,
    input wire [`TQ_TAG_W-1:0] vtx_open_tag,
    input wire                 vtx_freeze,
    input wire [`TQ_TAG_W-1:0] vtx_freeze_tag,
    input wire                 vtx_frz_valid,
    input wire [`TQ_TAG_W-1:0] vtx_frz_tag,
    input wire                 vtx_start,
    input wire [          2:0] vtx_region,
    input wire [`TQ_TAG_W-1:0] vtx_tag,
    input wire                 vtx_rel,
    input wire [          2:0] vtx_rel_region,
    input wire [`TQ_TAG_W-1:0] vtx_rel_tag,
    input wire                 va_valid,
    input wire [          2:0] va_region,
    input wire [`TQ_TAG_W-1:0] va_tag,
    input wire [`TQ_TAG_W-1:0] va_vtx_tag,

    input wire                 puppi_start,
    input wire [          2:0] puppi_region,
    input wire [`TQ_TAG_W-1:0] puppi_tag,
    input wire                 pp_valid,
    input wire [          2:0] pp_region,
    input wire [`TQ_TAG_W-1:0] pp_tag,

    input wire                 out_start,
    input wire [          2:0] out_region,
    input wire [`TQ_TAG_W-1:0] out_tag,
    input wire                 out_hdr_valid,

    input wire [`TQ_CFG_W-1:0] cfg_bank0,
    input wire [`TQ_CFG_W-1:0] cfg_bank1
);

  wire rst = !aresetn || !dp_rst_n;

  // ===========================================================================
  // Output frame shape
  // ===========================================================================
  wire [2:0] stream_valid = {m_pf2_tvalid, m_pf1_tvalid, m_pf0_tvalid};
  wire [2:0] stream_user = {m_pf2_tuser, m_pf1_tuser, m_pf0_tuser};
  wire [2:0] stream_last = {m_pf2_tlast, m_pf1_tlast, m_pf0_tlast};
  wire [63:0] stream_data[3];
  assign stream_data[0] = m_pf0_tdata;
  assign stream_data[1] = m_pf1_tdata;
  assign stream_data[2] = m_pf2_tdata;

  // Beat positions are counted from the previous header, so a frame that
  // is on time shows its next header when the count reaches 48.
  genvar s;
  generate
    for (s = 0; s < 3; s = s + 1) begin : g_stream
      reg        run_reg;
      reg  [5:0] beat_reg;
      wire       header = stream_valid[s] && stream_user[s];
      wire       idle_beat = beat_reg[2:0] == 3'd7 || beat_reg[2:0] == 3'd0;

      always @(posedge clk) begin
        if (rst) begin
          run_reg  <= 1'b0;
          beat_reg <= 6'd0;
        end else if (header) begin
          run_reg  <= 1'b1;
          beat_reg <= 6'd1;
        end else if (beat_reg != 6'd63) begin
          beat_reg <= beat_reg + 6'd1;
        end
      end

      // header period
      a_header_period :
      assert property (@(posedge clk) disable iff (rst) run_reg && beat_reg == 6'd48 |-> header);
      a_header_early :
      assert property (@(posedge clk) disable iff (rst)
          run_reg && beat_reg != 6'd48 |-> !stream_user[s]);

      // sideband
      a_user_valid :
      assert property (@(posedge clk) disable iff (rst) stream_user[s] |-> stream_valid[s]);
      a_idle_zero :
      assert property (@(posedge clk) disable iff (rst)
          !stream_valid[s] |-> stream_data[s] == 64'd0 && !stream_last[s] && !stream_user[s]);
      a_last_place :
      assert property (@(posedge clk) disable iff (rst)
          stream_last[s] |-> stream_valid[s] && run_reg && beat_reg == 6'd46);
      a_last_due :
      assert property (@(posedge clk) disable iff (rst)
          run_reg && beat_reg == 6'd46 |-> stream_last[s]);

      // beat pattern
      a_valid_pattern :
      assert property (@(posedge clk) disable iff (rst)
          run_reg && beat_reg >= 6'd1 && beat_reg <= 6'd47 |-> stream_valid[s] == !idle_beat);
      a_valid_outside :
      assert property (@(posedge clk) disable iff (rst)
          !run_reg && stream_valid[s] |-> stream_user[s]);
    end
  endgenerate

  // streams agree on the header
  a_header_together :
  assert property (@(posedge clk) disable iff (rst)
      (stream_valid & stream_user) != 3'd0 |-> (stream_valid & stream_user) == 3'b111);
  a_header_word :
  assert property (@(posedge clk) disable iff (rst)
      m_pf0_tvalid && m_pf0_tuser |-> m_pf1_tdata == m_pf0_tdata && m_pf2_tdata == m_pf0_tdata);

  // ===========================================================================
  // Unit outputs against downstream strobes
  // ===========================================================================
  a_rb_link :
  assert property (@(posedge clk) disable iff (rst) rb_valid == link_start);
  a_rb_link_id :
  assert property (@(posedge clk) disable iff (rst)
      link_start |-> rb_region == link_region && rb_tag == link_tag);

  a_lk_vtx :
  assert property (@(posedge clk) disable iff (rst) lk_valid == vtx_start);
  a_lk_vtx_id :
  assert property (@(posedge clk) disable iff (rst)
      vtx_start |-> lk_region == vtx_region && lk_tag == vtx_tag);

  a_va_puppi :
  assert property (@(posedge clk) disable iff (rst) va_valid == puppi_start);
  a_va_puppi_id :
  assert property (@(posedge clk) disable iff (rst)
      puppi_start |-> va_region == puppi_region && va_tag == puppi_tag);

  a_pp_out :
  assert property (@(posedge clk) disable iff (rst) pp_valid == out_start);
  a_pp_out_id :
  assert property (@(posedge clk) disable iff (rst)
      out_start |-> pp_region == out_region && pp_tag == out_tag);

  // vertex entry belongs to the region's own event
  a_vtx_tag :
  assert property (@(posedge clk) disable iff (rst) va_valid |-> va_vtx_tag == va_tag);

  // ===========================================================================
  // Configuration epoch per event
  // ===========================================================================
  // The epoch of each event number is taken at ing_hdr. A strobe whose event
  // was never opened since reset is also an error.
  reg [255:0] epoch_seen_reg;
  reg [255:0] epoch_bit_reg;

  always @(posedge clk) begin
    if (rst) begin
      epoch_seen_reg <= 256'd0;
    end else if (ing_hdr) begin
      epoch_seen_reg[ing_tag[`TQ_TAG_EV]] <= 1'b1;
      epoch_bit_reg[ing_tag[`TQ_TAG_EV]]  <= ing_tag[`TQ_TAG_EPOCH];
    end
  end

  function automatic epoch_ok(input [`TQ_TAG_W-1:0] tag);
    epoch_ok = epoch_seen_reg[tag[`TQ_TAG_EV]] &&
        epoch_bit_reg[tag[`TQ_TAG_EV]] == tag[`TQ_TAG_EPOCH];
  endfunction

  a_epoch_vtx_open :
  assert property (@(posedge clk) disable iff (rst) vtx_open && !ing_hdr |-> epoch_ok(
      vtx_open_tag
  ));
  a_epoch_vtx_open_hdr :
  assert property (@(posedge clk) disable iff (rst)
      vtx_open && ing_hdr |-> vtx_open_tag == ing_tag);
  a_epoch_lane :
  assert property (@(posedge clk) disable iff (rst) lane_sof |-> epoch_ok(lane_tag));
  a_epoch_ing_evt :
  assert property (@(posedge clk) disable iff (rst) ing_evt_valid |-> epoch_ok(ing_evt_tag));
  a_epoch_rb_rd :
  assert property (@(posedge clk) disable iff (rst) rb_rd |-> epoch_ok(rb_rd_tag));
  a_epoch_rb :
  assert property (@(posedge clk) disable iff (rst) rb_valid |-> epoch_ok(rb_tag));
  a_epoch_link :
  assert property (@(posedge clk) disable iff (rst) link_start |-> epoch_ok(link_tag));
  a_epoch_lk :
  assert property (@(posedge clk) disable iff (rst) lk_valid |-> epoch_ok(lk_tag));
  a_epoch_freeze :
  assert property (@(posedge clk) disable iff (rst) vtx_freeze |-> epoch_ok(vtx_freeze_tag));
  a_epoch_frz :
  assert property (@(posedge clk) disable iff (rst) vtx_frz_valid |-> epoch_ok(vtx_frz_tag));
  a_epoch_vtx :
  assert property (@(posedge clk) disable iff (rst) vtx_start |-> epoch_ok(vtx_tag));
  a_epoch_rel :
  assert property (@(posedge clk) disable iff (rst) vtx_rel |-> epoch_ok(vtx_rel_tag));
  a_epoch_va :
  assert property (@(posedge clk) disable iff (rst) va_valid |-> epoch_ok(va_tag));
  a_epoch_puppi :
  assert property (@(posedge clk) disable iff (rst) puppi_start |-> epoch_ok(puppi_tag));
  a_epoch_pp :
  assert property (@(posedge clk) disable iff (rst) pp_valid |-> epoch_ok(pp_tag));
  a_epoch_out :
  assert property (@(posedge clk) disable iff (rst) out_start |-> epoch_ok(out_tag));

  // ===========================================================================
  // Strobe schedule
  // ===========================================================================
  // Look-backs are guarded by the cycles since reset, so a reset between a
  // strobe and its successor never shows as a missing strobe. The long
  // $past delays cost about 1,300 checker flops, which is accepted.
  /* verilator lint_off TICKCOUNT */
  reg [7:0] up_cycles_reg;

  always @(posedge clk) begin
    if (rst) begin
      up_cycles_reg <= 8'd0;
    end else if (up_cycles_reg != 8'd255) begin
      up_cycles_reg <= up_cycles_reg + 8'd1;
    end
  end

  wire m_header = m_pf0_tvalid && m_pf0_tuser;

  // header registered to region 0 read
  a_sched_rd :
  assert property (@(posedge clk) disable iff (rst) rb_rd && rb_rd_region == 3'd0 |-> $past(
      ing_hdr, 51
  ) && $past(
      ing_tag, 51
  ) == rb_rd_tag);
  a_sched_rd_due :
  assert property (@(posedge clk) disable iff (rst) up_cycles_reg >= 8'd51 && $past(
      ing_hdr, 51
  ) |-> rb_rd && rb_rd_region == 3'd0);

  // event status, vertex freeze, output header
  a_sched_vtx_open :
  assert property (@(posedge clk) disable iff (rst) ing_hdr == vtx_open);
  a_sched_evt :
  assert property (@(posedge clk) disable iff (rst)
      up_cycles_reg >= 8'd50 |-> ing_evt_valid == $past(
      ing_hdr, 50
  ));
  a_sched_freeze :
  assert property (@(posedge clk) disable iff (rst) up_cycles_reg >= 8'd73 |-> vtx_freeze == $past(
      ing_hdr, 73
  ));
  a_sched_freeze_tag :
  assert property (@(posedge clk) disable iff (rst) vtx_freeze |-> vtx_freeze_tag == $past(
      ing_tag, 73
  ));
  a_sched_frz :
  assert property (@(posedge clk) disable iff (rst)
      up_cycles_reg >= 8'd1 |-> vtx_frz_valid == $past(
      vtx_freeze
  ));
  a_sched_out_hdr :
  assert property (@(posedge clk) disable iff (rst)
      up_cycles_reg >= 8'd131 |-> out_hdr_valid == $past(
      ing_hdr, 131
  ));

  // fixed latency, header registered on cycle 1 and sent on cycle 133
  a_latency :
  assert property (@(posedge clk) disable iff (rst) m_header |-> $past(ing_hdr, 132));
  a_latency_due :
  assert property (@(posedge clk) disable iff (rst) up_cycles_reg >= 8'd132 && $past(
      ing_hdr, 132
  ) |-> m_header);

  // region hand-offs
  a_sched_link :
  assert property (@(posedge clk) disable iff (rst) up_cycles_reg >= 8'd1 |-> link_start == $past(
      rb_rd
  ));
  a_sched_link_id :
  assert property (@(posedge clk) disable iff (rst) link_start |-> link_region == $past(
      rb_rd_region
  ) && link_tag == $past(
      rb_rd_tag
  ));
  a_sched_vtx :
  assert property (@(posedge clk) disable iff (rst) up_cycles_reg >= 8'd26 |-> vtx_start == $past(
      link_start, 26
  ));
  a_sched_vtx_id :
  assert property (@(posedge clk) disable iff (rst) vtx_start |-> vtx_region == $past(
      link_region, 26
  ) && vtx_tag == $past(
      link_tag, 26
  ));
  a_sched_rel :
  assert property (@(posedge clk) disable iff (rst) up_cycles_reg >= 8'd1 |-> vtx_rel == $past(
      vtx_start
  ));
  a_sched_rel_id :
  assert property (@(posedge clk) disable iff (rst) vtx_rel |-> vtx_rel_region == $past(
      vtx_region
  ) && vtx_rel_tag == $past(
      vtx_tag
  ));
  a_sched_puppi :
  assert property (@(posedge clk) disable iff (rst) up_cycles_reg >= 8'd1 |-> puppi_start == $past(
      vtx_rel
  ));
  a_sched_puppi_id :
  assert property (@(posedge clk) disable iff (rst) puppi_start |-> puppi_region == $past(
      vtx_rel_region
  ) && puppi_tag == $past(
      vtx_rel_tag
  ));
  a_sched_out :
  assert property (@(posedge clk) disable iff (rst) up_cycles_reg >= 8'd36 |-> out_start == $past(
      puppi_start, 36
  ));
  a_sched_out_id :
  assert property (@(posedge clk) disable iff (rst) out_start |-> out_region == $past(
      puppi_region, 36
  ) && out_tag == $past(
      puppi_tag, 36
  ));

  /* verilator lint_on TICKCOUNT */

  // ===========================================================================
  // Read-bank region sequence
  // ===========================================================================
  reg                 read_run_reg;
  reg [          3:0] read_gap_reg;
  reg [          2:0] read_region_reg;
  reg [`TQ_TAG_W-1:0] read_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_run_reg <= 1'b0;
      read_gap_reg <= 4'd0;
    end else if (rb_rd) begin
      read_run_reg    <= 1'b1;
      read_gap_reg    <= 4'd1;
      read_region_reg <= rb_rd_region;
      read_tag_reg    <= rb_rd_tag;
    end else if (read_gap_reg != 4'd15) begin
      read_gap_reg <= read_gap_reg + 4'd1;
    end
  end

  wire [2:0] read_next_region = (read_region_reg == 3'd5) ? 3'd0 : read_region_reg + 3'd1;

  a_rd_first :
  assert property (@(posedge clk) disable iff (rst)
      rb_rd && !read_run_reg |-> rb_rd_region == 3'd0);
  a_rd_due :
  assert property (@(posedge clk) disable iff (rst)
      read_run_reg && read_gap_reg == 4'd8 |-> rb_rd && rb_rd_region == read_next_region);
  a_rd_early :
  assert property (@(posedge clk) disable iff (rst)
      read_run_reg && read_gap_reg != 4'd8 |-> !rb_rd);
  a_rd_same_event :
  assert property (@(posedge clk) disable iff (rst)
      rb_rd && read_run_reg && read_region_reg != 3'd5 |-> rb_rd_tag == read_tag_reg);
  a_rd_next_event :
  assert property (@(posedge clk) disable iff (rst)
      rb_rd && read_run_reg && read_region_reg == 3'd5
      |-> rb_rd_tag[`TQ_TAG_EV] == read_tag_reg[`TQ_TAG_EV] + 8'd1);

  // ===========================================================================
  // Bank in use
  // ===========================================================================
  // An event reads its bank from its header until its last region leaves
  // tq_outsort, so a bank must hold while an event of its epoch is in flight.
  localparam BANK_HOLD = `TQ_LATENCY + `TQ_FRAME;
  reg [7:0] bank_busy_reg[2];

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      always @(posedge clk) begin
        if (!aresetn) begin
          bank_busy_reg[b] <= 8'd0;
        end else if (ing_hdr && ing_tag[`TQ_TAG_EPOCH] == b) begin
          bank_busy_reg[b] <= 8'(BANK_HOLD);
        end else if (bank_busy_reg[b] != 8'd0) begin
          bank_busy_reg[b] <= bank_busy_reg[b] - 8'd1;
        end
      end
    end
  endgenerate

  // The count covers earlier events only on a header cycle, so a snapshot
  // into a bank that an earlier event still reads fails here.
  a_bank0_held :
  assert property (@(posedge clk) disable iff (!aresetn)
      bank_busy_reg[0] != 8'd0 |=> cfg_bank0 == $past(cfg_bank0));
  a_bank1_held :
  assert property (@(posedge clk) disable iff (!aresetn)
      bank_busy_reg[1] != 8'd0 |=> cfg_bank1 == $past(cfg_bank1));

endmodule

bind tq_pfc tq_pfc_chk u_pfc_chk (.*);
