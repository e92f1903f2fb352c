// =============================================================================
// tq_jetmet_chk.sv : tq_jetmet output frame and APB pin checker
// =============================================================================
`include "tq_jm_defs.vh"

module tq_jetmet_chk (
    input wire clk,
    input wire aresetn,
    input wire presetn,

    input wire        m_jet_tvalid,
    input wire [63:0] m_jet_tdata,
    input wire        m_jet_tlast,
    input wire        m_jet_tuser,

    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [ 3:0] pstrb,
    input wire [31:0] prdata,
    input wire        pready,
    input wire        pslverr
);

  // ===========================================================================
  // Register offsets
  // ===========================================================================
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_LATENCY = 12'h004;
  localparam [11:0] REG_CTRL = 12'h008;
  localparam [11:0] REG_STATE = 12'h010;
  localparam [11:0] REG_EVENT = 12'h014;
  localparam [11:0] REG_ORBIT = 12'h018;
  localparam [11:0] REG_ERR = 12'h01C;
  localparam [11:0] REG_VERSION = 12'h020;
  localparam [11:0] REG_SEED_THR = 12'h100;
  localparam [11:0] REG_CONE_R = 12'h104;
  localparam [11:0] REG_JET_THR = 12'h108;
  localparam [11:0] REG_ETA_MAX = 12'h10C;
  localparam [11:0] REG_ORBIT_LEN = 12'h110;
  localparam [11:0] REG_COUNT = 12'h200;
  localparam [11:0] REG_COUNT_LAST = REG_COUNT + 12'd4 * (`TQJ_NCOUNT - 1);

  localparam [5:0] OUT_LAST = `TQJ_OBEAT_MAG;
  localparam [5:0] OUT_PERIOD = `TQJ_FRAME;

  // ===========================================================================
  // Checker arming and datapath clears
  // ===========================================================================
  // The checker arms on the first cycle with both resets low, because the
  // design starts from random state and only the reset makes it known.
  reg armed_reg;
  initial armed_reg = 1'b0;
  always @(posedge clk) if (!aresetn && !presetn) armed_reg <= 1'b1;

  wire [11:0] offset = {paddr[11:2], 2'b00};
  wire apb_done = psel && penable && pready;
  wire write_done = apb_done && pwrite;
  wire read_done = apb_done && !pwrite;

  // A resync clears the datapath on the cycle after its write completes,
  // as aresetn low on that cycle would.
  wire resync_write = write_done && !pslverr && offset == REG_CTRL && pstrb[0] && pwdata[1];
  reg resync_reg;
  reg clear_reg;
  wire dp_clear = !aresetn || resync_reg;

  always @(posedge clk) begin
    resync_reg <= resync_write;
    clear_reg  <= dp_clear;
  end

  // ===========================================================================
  // Output frame shape
  // ===========================================================================
  wire out_header = m_jet_tvalid && m_jet_tuser;

  reg run_reg;
  reg [5:0] beat_reg;

  always @(posedge clk) begin
    if (dp_clear) begin
      run_reg  <= 1'b0;
      beat_reg <= 6'd0;
    end else if (out_header) begin
      run_reg  <= 1'b1;
      beat_reg <= 6'd1;
    end else if (beat_reg != 6'd63) begin
      beat_reg <= beat_reg + 6'd1;
    end
  end

  // header period
  a_header_period :
  assert property (@(posedge clk) disable iff (!armed_reg || dp_clear)
      run_reg && beat_reg == OUT_PERIOD |-> out_header);
  a_header_early :
  assert property (@(posedge clk) disable iff (!armed_reg || dp_clear)
      run_reg && beat_reg != OUT_PERIOD |-> !m_jet_tuser);

  // beat pattern
  a_frame_beats :
  assert property (@(posedge clk) disable iff (!armed_reg || dp_clear)
      run_reg && beat_reg >= 6'd1 && beat_reg <= OUT_LAST |-> m_jet_tvalid && !m_jet_tuser);
  a_idle_beats :
  assert property (@(posedge clk) disable iff (!armed_reg || dp_clear)
      run_reg && beat_reg > OUT_LAST && beat_reg < OUT_PERIOD |-> !m_jet_tvalid);
  a_valid_outside :
  assert property (@(posedge clk) disable iff (!armed_reg || dp_clear)
      !run_reg && m_jet_tvalid |-> m_jet_tuser);

  // sideband
  a_last_place :
  assert property (@(posedge clk) disable iff (!armed_reg || dp_clear)
      m_jet_tlast |-> m_jet_tvalid && run_reg && beat_reg == OUT_LAST);
  a_last_due :
  assert property (@(posedge clk) disable iff (!armed_reg || dp_clear)
      run_reg && beat_reg == OUT_LAST |-> m_jet_tlast);
  a_idle_zero :
  assert property (@(posedge clk) disable iff (!armed_reg)
      !m_jet_tvalid |-> m_jet_tdata == 64'd0 && !m_jet_tlast && !m_jet_tuser);

  // the edge that samples a datapath clear empties the output register
  a_clear_quiet :
  assert property (@(posedge clk) disable iff (!armed_reg) clear_reg |-> !m_jet_tvalid);

  // ===========================================================================
  // Event, BX and epoch of consecutive output headers
  // ===========================================================================
  reg                    known_reg;
  reg                    epoch_reg;
  reg [   `TQJ_BX_W-1:0] bx_reg;
  reg [`TQJ_EVNUM_W-1:0] event_reg;

  always @(posedge clk) begin
    if (dp_clear) begin
      known_reg <= 1'b0;
    end else if (out_header) begin
      known_reg <= 1'b1;
      epoch_reg <= m_jet_tdata[`TQJ_OHDR_EPOCH];
      bx_reg    <= m_jet_tdata[`TQJ_OHDR_BX];
      event_reg <= m_jet_tdata[`TQJ_OHDR_EVNUM];
    end
  end

  wire                    hdr_orbit = m_jet_tdata[`TQJ_OHDR_ORBIT];
  wire [   `TQJ_BX_W-1:0] bx_step = bx_reg + `TQJ_BX_STEP;
  wire [`TQJ_EVNUM_W-1:0] event_step = event_reg + 1'b1;

  // The first frame after a clear is the aligning event: event 0, orbit start.
  a_align_first :
  assert property (@(posedge clk) disable iff (!armed_reg || dp_clear)
      out_header && !known_reg |-> m_jet_tdata[`TQJ_OHDR_EVNUM] == '0 && hdr_orbit);
  a_event_step :
  assert property (@(posedge clk) disable iff (!armed_reg || dp_clear)
      out_header && known_reg |-> m_jet_tdata[`TQJ_OHDR_EVNUM] == event_step);
  a_bx_step :
  assert property (@(posedge clk) disable iff (!armed_reg || dp_clear)
      out_header && known_reg && !hdr_orbit |-> m_jet_tdata[`TQJ_OHDR_BX] == bx_step);

  // a snapshot only happens on an orbit start, so the epoch holds within an orbit
  a_epoch_orbit :
  assert property (@(posedge clk) disable iff (!armed_reg || dp_clear)
      out_header && known_reg && !hdr_orbit |-> m_jet_tdata[`TQJ_OHDR_EPOCH] == epoch_reg);
  a_header_spare :
  assert property (@(posedge clk) disable iff (!armed_reg || dp_clear)
      out_header |-> m_jet_tdata[31:22] == '0);

  // ===========================================================================
  // APB timing
  // ===========================================================================
  reg setup_reg;
  reg first_reg;
  reg [1:0] presetn_hist_reg;

  wire first_access = psel && penable && setup_reg;
  wire second_access = psel && penable && first_reg;
  wire calm = presetn && presetn_hist_reg == 2'b11;

  always @(posedge clk) begin
    setup_reg        <= psel && !penable;
    first_reg        <= first_access && !pready;
    presetn_hist_reg <= {presetn_hist_reg[0], presetn};
  end

  a_wait_state :
  assert property (@(posedge clk) disable iff (!armed_reg) first_access |-> !pready);
  a_complete :
  assert property (@(posedge clk) disable iff (!armed_reg) second_access && calm |-> pready);
  a_pready_presetn :
  assert property (@(posedge clk) disable iff (!armed_reg) !presetn |-> !pready);
  a_pslverr_pready :
  assert property (@(posedge clk) disable iff (!armed_reg) pslverr |-> pready && psel && penable);
  a_prdata_zero :
  assert property (@(posedge clk) disable iff (!armed_reg) prdata != 32'd0 |-> read_done);

  // ===========================================================================
  // Refused accesses
  // ===========================================================================
  function automatic is_mapped(input [11:0] where);
    is_mapped = where == REG_ID || where == REG_LATENCY || where == REG_CTRL ||
        where == REG_STATE || where == REG_EVENT || where == REG_ORBIT || where == REG_ERR ||
        where == REG_VERSION || (where >= REG_SEED_THR && where <= REG_ORBIT_LEN) ||
        (where >= REG_COUNT && where <= REG_COUNT_LAST);
  endfunction

  function automatic is_read_only(input [11:0] where);
    is_read_only = where == REG_ID || where == REG_LATENCY || where == REG_STATE ||
        where == REG_EVENT || where == REG_ORBIT || where == REG_VERSION;
  endfunction

  function automatic [31:0] merge(input [31:0] old, input [31:0] data, input [3:0] strb);
    integer i;
    for (i = 0; i < 4; i = i + 1) merge[8*i+:8] = strb[i] ? data[8*i+:8] : old[8*i+:8];
  endfunction

  // Staging copy as the bus has written it. Only writes without pslverr
  // change it, so the copy follows from the pins alone.
  reg  [31:0] seed_thr_reg;
  reg  [31:0] cone_r_reg;
  reg  [31:0] jet_thr_reg;
  reg  [31:0] eta_max_reg;
  reg  [31:0] orbit_len_reg;

  wire [31:0] cone_r_new = merge(cone_r_reg, pwdata, pstrb) & 32'h0000_00FF;
  wire [31:0] orbit_len_new = merge(orbit_len_reg, pwdata, pstrb) & 32'h0000_03FF;

  always @(posedge clk) begin
    if (!presetn) begin
      seed_thr_reg  <= {18'd0, `TQJ_DEF_SEED_THR};
      cone_r_reg    <= {25'd0, `TQJ_DEF_CONE_R};
      jet_thr_reg   <= {16'd0, `TQJ_DEF_JET_THR};
      eta_max_reg   <= {20'd0, `TQJ_DEF_ETA_MAX};
      orbit_len_reg <= {22'd0, `TQJ_DEF_ORBIT_LEN};
    end else if (write_done && !pslverr) begin
      case (offset)
        REG_SEED_THR:  seed_thr_reg <= merge(seed_thr_reg, pwdata, pstrb) & 32'h0000_3FFF;
        REG_CONE_R:    cone_r_reg <= cone_r_new;
        REG_JET_THR:   jet_thr_reg <= merge(jet_thr_reg, pwdata, pstrb) & 32'h0000_FFFF;
        REG_ETA_MAX:   eta_max_reg <= merge(eta_max_reg, pwdata, pstrb) & 32'h0000_0FFF;
        REG_ORBIT_LEN: orbit_len_reg <= orbit_len_new;
        default:       ;
      endcase
    end
  end

  reg staging_known_reg;
  initial staging_known_reg = 1'b0;
  always @(posedge clk) if (!presetn) staging_known_reg <= 1'b1;

  a_unmapped :
  assert property (@(posedge clk) disable iff (!armed_reg) apb_done && !is_mapped(
      offset
  ) |-> pslverr && prdata == 32'd0);
  a_read_mapped :
  assert property (@(posedge clk) disable iff (!armed_reg) read_done && is_mapped(
      offset
  ) |-> !pslverr);
  a_write_read_only :
  assert property (@(posedge clk) disable iff (!armed_reg) write_done && is_read_only(
      offset
  ) |-> pslverr);
  a_cone_r_limit :
  assert property (@(posedge clk) disable iff (!armed_reg || !staging_known_reg)
      write_done && offset == REG_CONE_R && cone_r_new > `TQJ_CONE_R_MAX |-> pslverr);
  a_orbit_len_limit :
  assert property (@(posedge clk) disable iff (!armed_reg || !staging_known_reg)
      write_done && offset == REG_ORBIT_LEN && orbit_len_new < `TQJ_ORBIT_LEN_MIN |-> pslverr);

  // constant registers
  a_read_id :
  assert property (@(posedge clk) disable iff (!armed_reg)
      read_done && offset == REG_ID |-> prdata == `TQJ_ID_VALUE);
  a_read_latency :
  assert property (@(posedge clk) disable iff (!armed_reg)
      read_done && offset == REG_LATENCY |-> prdata == `TQJ_LATENCY);
  a_read_version :
  assert property (@(posedge clk) disable iff (!armed_reg)
      read_done && offset == REG_VERSION |-> prdata == `TQJ_VERSION_VALUE);

  // staging reads over an access that presetn left alone
  function automatic [31:0] staging_value(input [11:0] where);
    case (where)
      REG_SEED_THR: staging_value = seed_thr_reg;
      REG_CONE_R:   staging_value = cone_r_reg;
      REG_JET_THR:  staging_value = jet_thr_reg;
      REG_ETA_MAX:  staging_value = eta_max_reg;
      default:      staging_value = orbit_len_reg;
    endcase
  endfunction

  a_read_staging :
  assert property (@(posedge clk) disable iff (!armed_reg || !staging_known_reg)
      read_done && calm && offset >= REG_SEED_THR && offset <= REG_ORBIT_LEN
      |-> prdata == staging_value(
      offset
  ));

endmodule

bind tq_jetmet tq_jetmet_chk u_jetmet_chk (.*);
