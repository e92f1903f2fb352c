// =============================================================================
// tq_pv_ctrl_regs.v : APB register file and configuration staging
// =============================================================================
`include "tq_pv_defs.vh"

module tq_pv_ctrl_regs #(
    parameter CNT_W  = 32,
    parameter ADDR_W = 12,
    parameter DATA_W = 32
) (
    input  wire                         clk,
    input  wire                         presetn,
    input  wire                         psel,
    input  wire                         penable,
    input  wire                         pwrite,
    input  wire [           ADDR_W-1:0] paddr,
    input  wire [           DATA_W-1:0] pwdata,
    input  wire [         DATA_W/8-1:0] pstrb,
    output wire [           DATA_W-1:0] prdata,
    output wire                         pready,
    output wire                         pslverr,
    input  wire [       `TQV_CFG_W-1:0] cfg_default,
    input  wire                         snapshot,
    input  wire                         epoch,
    input  wire                         aligned,
    input  wire [     `TQV_EVNUM_W-1:0] event_count,
    input  wire [     `TQV_EVNUM_W-1:0] orbit_count,
    input  wire [`TQV_NCOUNT*CNT_W-1:0] counts,
    input  wire [      `TQV_NCOUNT-1:0] sticky,
    output wire [       `TQV_CFG_W-1:0] stage,
    output wire                         commit,
    output wire [      `TQV_PORT_W-1:0] ref_port,
    output wire                         resync,
    output wire                         clear_all,
    output wire [      `TQV_NCOUNT-1:0] count_clear,
    output wire [      `TQV_NCOUNT-1:0] sticky_clear
);

  // ===========================================================================
  // Register map
  // ===========================================================================
  localparam BYTES = DATA_W / 8;
  localparam BYTE_W = 8;
  localparam OFFSET_W = 2;
  localparam CNT_IDX_W = 4;

  localparam [ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam [ADDR_W-1:0] ADDR_LATENCY = 12'h004;
  localparam [ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam [ADDR_W-1:0] ADDR_REF_PORT = 12'h00c;
  localparam [ADDR_W-1:0] ADDR_STATE = 12'h010;
  localparam [ADDR_W-1:0] ADDR_EVENT = 12'h014;
  localparam [ADDR_W-1:0] ADDR_ORBIT = 12'h018;
  localparam [ADDR_W-1:0] ADDR_ERR = 12'h01c;
  localparam [ADDR_W-1:0] ADDR_VERSION = 12'h020;
  localparam [ADDR_W-1:0] ADDR_PT_MIN = 12'h100;
  localparam [ADDR_W-1:0] ADDR_PT_MAX = 12'h104;
  localparam [ADDR_W-1:0] ADDR_ETA_MAX = 12'h108;
  localparam [ADDR_W-1:0] ADDR_WINDOW = 12'h10c;
  localparam [ADDR_W-1:0] ADDR_PEAK_MIN = 12'h110;
  localparam [ADDR_W-1:0] ADDR_ORBIT_LEN = 12'h114;
  localparam [ADDR_W-1:0] ADDR_COUNT = 12'h200;
  localparam [ADDR_W-1:0] ADDR_COUNT_END = ADDR_COUNT + BYTES * `TQV_NCOUNT;

  localparam [DATA_W-1:0] ID_VALUE = `TQV_ID_VALUE;
  localparam [DATA_W-1:0] LATENCY_VALUE = `TQV_LATENCY;
  localparam [DATA_W-1:0] VERSION_VALUE = `TQV_VERSION_VALUE;

  // fields
  localparam CTRL_COMMIT = 0;
  localparam CTRL_RESYNC = 1;
  localparam CTRL_CLEAR = 2;
  localparam STATE_EPOCH = 0;
  localparam STATE_ALIGNED = 1;
  localparam PT_W = `TQV_PT_W;
  localparam ETA_W = `TQV_ETA_W;
  localparam WIN_W = `TQV_WIN_W;
  localparam PEAK_MIN_W = `TQV_PEAK_MIN_W;
  localparam OLEN_W = `TQV_ORBIT_LEN_W;
  localparam PORT_W = `TQV_PORT_W;

  // staging write selects
  localparam ST_PT_MIN = 0;
  localparam ST_PT_MAX = 1;
  localparam ST_ETA_MAX = 2;
  localparam ST_WINDOW = 3;
  localparam ST_PEAK_MIN = 4;
  localparam ST_ORBIT_LEN = 5;
  localparam ST_N = 6;

  // limits
  localparam [WIN_W-1:0] WIN_MIN = `TQV_WIN_MIN;
  localparam [WIN_W-1:0] WIN_MAX = `TQV_WIN_MAX;
  localparam [OLEN_W-1:0] OLEN_MIN = `TQV_ORBIT_LEN_MIN;
  localparam [PORT_W-1:0] PORT_MAX = `TQV_REF_PORT_MAX;

  reg  [`TQV_CFG_W-1:0] stage_reg;
  reg                   commit_reg;
  reg  [    PORT_W-1:0] ref_port_reg;
  reg                   resync_reg;

  // ===========================================================================
  // Address decode
  // ===========================================================================
  // the byte offset within a word is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    ADDR_W-1:0] paddr_word = paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    ADDR_W-1:0] addr = {paddr_word[ADDR_W-1:OFFSET_W], {OFFSET_W{1'b0}}};
  wire                  in_count = (addr >= ADDR_COUNT) & (addr < ADDR_COUNT_END);
  wire [ CNT_IDX_W-1:0] count_index = addr[OFFSET_W+:CNT_IDX_W];

  // ===========================================================================
  // Read image
  // ===========================================================================
  reg  [    DATA_W-1:0] image;
  reg                   mapped;
  reg                   read_only;
  reg                   staged;

  always @* begin
    image     = {DATA_W{1'b0}};
    mapped    = 1'b1;
    read_only = 1'b0;
    staged    = 1'b0;
    case (addr)
      ADDR_ID: begin
        image     = ID_VALUE;
        read_only = 1'b1;
      end
      ADDR_LATENCY: begin
        image     = LATENCY_VALUE;
        read_only = 1'b1;
      end
      ADDR_CTRL:     image[CTRL_COMMIT] = commit_reg;
      ADDR_REF_PORT: image[PORT_W-1:0] = ref_port_reg;
      ADDR_STATE: begin
        image[STATE_EPOCH]   = epoch ^ snapshot;
        image[STATE_ALIGNED] = aligned;
        read_only            = 1'b1;
      end
      ADDR_EVENT: begin
        image     = event_count;
        read_only = 1'b1;
      end
      ADDR_ORBIT: begin
        image     = orbit_count;
        read_only = 1'b1;
      end
      ADDR_ERR:      image[`TQV_NCOUNT-1:0] = sticky;
      ADDR_VERSION: begin
        image     = VERSION_VALUE;
        read_only = 1'b1;
      end
      ADDR_PT_MIN: begin
        image[PT_W-1:0] = stage_reg[`TQV_CFG_PT_MIN];
        staged          = 1'b1;
      end
      ADDR_PT_MAX: begin
        image[PT_W-1:0] = stage_reg[`TQV_CFG_PT_MAX];
        staged          = 1'b1;
      end
      ADDR_ETA_MAX: begin
        image[ETA_W-1:0] = stage_reg[`TQV_CFG_ETA_MAX];
        staged           = 1'b1;
      end
      ADDR_WINDOW: begin
        image[WIN_W-1:0] = stage_reg[`TQV_CFG_WIN];
        staged           = 1'b1;
      end
      ADDR_PEAK_MIN: begin
        image[PEAK_MIN_W-1:0] = stage_reg[`TQV_CFG_PEAK_MIN];
        staged                = 1'b1;
      end
      ADDR_ORBIT_LEN: begin
        image[OLEN_W-1:0] = stage_reg[`TQV_CFG_ORBIT_LEN];
        staged            = 1'b1;
      end
      default: begin
        if (in_count) begin
          image = counts[count_index*CNT_W+:CNT_W];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // ===========================================================================
  // Write merge and limits
  // ===========================================================================
  wire [DATA_W-1:0] byte_mask;
  wire [DATA_W-1:0] merged;
  wire [DATA_W-1:0] ones;

  genvar b;
  generate
    for (b = 0; b < BYTES; b = b + 1) begin : g_byte
      assign byte_mask[b*BYTE_W+:BYTE_W] = {BYTE_W{pstrb[b]}};
    end
  endgenerate

  assign merged = (image & ~byte_mask) | (pwdata & byte_mask);
  assign ones   = pwdata & byte_mask;

  wire to_window = addr == ADDR_WINDOW;
  wire to_olen = addr == ADDR_ORBIT_LEN;
  wire to_ref = addr == ADDR_REF_PORT;
  wire refused = (to_window & ((merged[WIN_W-1:0] < WIN_MIN) | (merged[WIN_W-1:0] > WIN_MAX))) |
                 (to_olen & (merged[OLEN_W-1:0] < OLEN_MIN)) |
                 (to_ref & (merged[PORT_W-1:0] > PORT_MAX));

  wire [ST_N-1:0] st_hit;

  assign st_hit[ST_PT_MIN]    = addr == ADDR_PT_MIN;
  assign st_hit[ST_PT_MAX]    = addr == ADDR_PT_MAX;
  assign st_hit[ST_ETA_MAX]   = addr == ADDR_ETA_MAX;
  assign st_hit[ST_WINDOW]    = to_window;
  assign st_hit[ST_PEAK_MIN]  = addr == ADDR_PEAK_MIN;
  assign st_hit[ST_ORBIT_LEN] = to_olen;

  wire [`TQV_NCOUNT-1:0] count_hit;

  genvar i;
  generate
    for (i = 0; i < `TQV_NCOUNT; i = i + 1) begin : g_count_hit
      assign count_hit[i] = in_count & (count_index == i);
    end
  endgenerate

  // ===========================================================================
  // Access phase
  // ===========================================================================
  // The first access cycle registers the read data, the checks and one-hot
  // write selects, so the completing cycle decodes nothing from the bus.
  reg                    ready_reg;
  reg                    write_reg;
  reg  [     DATA_W-1:0] data_reg;
  reg                    error_reg;
  reg                    staged_reg;
  reg  [       ST_N-1:0] st_sel_reg;
  reg  [`TQV_NCOUNT-1:0] count_sel_reg;
  reg                    ctrl_sel_reg;
  reg                    ref_sel_reg;
  reg                    err_sel_reg;
  wire                   first = psel & penable & ~ready_reg;
  wire                   count_write = pwrite & pstrb[0] & pwdata[0];

  always @(posedge clk) begin
    if (!presetn) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= first;
    end
  end

  always @(posedge clk) begin
    if (!presetn) begin
      write_reg     <= 1'b0;
      data_reg      <= {DATA_W{1'b0}};
      error_reg     <= 1'b0;
      staged_reg    <= 1'b0;
      st_sel_reg    <= {ST_N{1'b0}};
      count_sel_reg <= {`TQV_NCOUNT{1'b0}};
      ctrl_sel_reg  <= 1'b0;
      ref_sel_reg   <= 1'b0;
      err_sel_reg   <= 1'b0;
    end else if (first) begin
      write_reg     <= pwrite;
      data_reg      <= ~pwrite ? image : (addr == ADDR_ERR) ? ones : merged;
      error_reg     <= ~mapped | (pwrite & (read_only | refused));
      staged_reg    <= pwrite & staged;
      st_sel_reg    <= {ST_N{pwrite}} & st_hit;
      count_sel_reg <= {`TQV_NCOUNT{count_write}} & count_hit;
      ctrl_sel_reg  <= pwrite & pstrb[0] & (addr == ADDR_CTRL);
      ref_sel_reg   <= pwrite & to_ref;
      err_sel_reg   <= pwrite & (addr == ADDR_ERR);
    end
  end

  // COMMIT is looked at on the completing cycle, so a staging write that
  // completes on the snapshot cycle is refused and one on the next cycle
  // goes through.
  wire done = ready_reg & presetn;
  wire fail = error_reg | (staged_reg & commit_reg);
  wire write_ok = done & write_reg & ~fail;

  assign pready  = done;
  assign pslverr = done & fail;
  assign prdata  = {DATA_W{done & ~write_reg}} & data_reg;

  // ===========================================================================
  // Register writes
  // ===========================================================================
  wire [ST_N-1:0] st_write = {ST_N{write_ok}} & st_sel_reg;
  wire            to_ctrl = write_ok & ctrl_sel_reg;

  always @(posedge clk) begin
    if (!presetn) begin
      stage_reg <= cfg_default;
    end else begin
      if (st_write[ST_PT_MIN]) begin
        stage_reg[`TQV_CFG_PT_MIN] <= data_reg[PT_W-1:0];
      end
      if (st_write[ST_PT_MAX]) begin
        stage_reg[`TQV_CFG_PT_MAX] <= data_reg[PT_W-1:0];
      end
      if (st_write[ST_ETA_MAX]) begin
        stage_reg[`TQV_CFG_ETA_MAX] <= data_reg[ETA_W-1:0];
      end
      if (st_write[ST_WINDOW]) begin
        stage_reg[`TQV_CFG_WIN] <= data_reg[WIN_W-1:0];
      end
      if (st_write[ST_PEAK_MIN]) begin
        stage_reg[`TQV_CFG_PEAK_MIN] <= data_reg[PEAK_MIN_W-1:0];
      end
      if (st_write[ST_ORBIT_LEN]) begin
        stage_reg[`TQV_CFG_ORBIT_LEN] <= data_reg[OLEN_W-1:0];
      end
    end
  end

  // A CTRL write on the snapshot cycle lands after the snapshot, so a COMMIT
  // set waits for the next orbit start and a clear does not cancel it.
  always @(posedge clk) begin
    if (!presetn) begin
      commit_reg   <= 1'b0;
      ref_port_reg <= {PORT_W{1'b0}};
      resync_reg   <= 1'b0;
    end else begin
      if (to_ctrl) begin
        commit_reg <= data_reg[CTRL_COMMIT];
      end else if (snapshot) begin
        commit_reg <= 1'b0;
      end
      if (write_ok & ref_sel_reg) begin
        ref_port_reg <= data_reg[PORT_W-1:0];
      end
      resync_reg <= to_ctrl & data_reg[CTRL_RESYNC];
    end
  end

  // ===========================================================================
  // Status clears
  // ===========================================================================
  assign count_clear  = {`TQV_NCOUNT{write_ok}} & count_sel_reg;
  assign sticky_clear = {`TQV_NCOUNT{write_ok & err_sel_reg}} & data_reg[`TQV_NCOUNT-1:0];
  assign clear_all    = to_ctrl & data_reg[CTRL_CLEAR];

  assign stage        = stage_reg;
  assign commit       = commit_reg;
  assign ref_port     = ref_port_reg;
  assign resync       = resync_reg;

endmodule
