// =============================================================================
// tq_ctrl_regs.v : APB register file and configuration staging
// =============================================================================
`include "tq_defs.vh"

module tq_ctrl_regs #(
    parameter STAT_N = 26,
    parameter CNT_W  = 32,
    parameter ADDR_W = 12,
    parameter DATA_W = 32,
    parameter PORT_W = 3
) (
    input  wire                    clk,
    input  wire                    presetn,
    input  wire                    psel,
    input  wire                    penable,
    input  wire                    pwrite,
    input  wire [      ADDR_W-1:0] paddr,
    input  wire [      DATA_W-1:0] pwdata,
    input  wire [    DATA_W/8-1:0] pstrb,
    output wire [      DATA_W-1:0] prdata,
    output wire                    pready,
    output wire                    pslverr,
    input  wire [   `TQ_CFG_W-1:0] cfg_default,
    input  wire                    snapshot,
    input  wire                    epoch,
    input  wire                    aligned,
    input  wire [ `TQ_EVNUM_W-1:0] event_count,
    input  wire [ `TQ_EVNUM_W-1:0] orbit_count,
    input  wire [STAT_N*CNT_W-1:0] counts,
    input  wire [      STAT_N-1:0] sticky,
    output wire [   `TQ_CFG_W-1:0] stage,
    output wire                    commit,
    output wire [      PORT_W-1:0] ref_port,
    output wire                    resync,
    output wire                    clear_all,
    output wire [      STAT_N-1:0] count_clear,
    output wire [      STAT_N-1:0] sticky_clear
);

  // ===========================================================================
  // Register map
  // ===========================================================================
  localparam BYTES = DATA_W / 8;
  localparam BYTE_W = 8;
  localparam OFFSET_W = 2;

  localparam [ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam [ADDR_W-1:0] ADDR_LATENCY = 12'h004;
  localparam [ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam [ADDR_W-1:0] ADDR_REF_PORT = 12'h00c;
  localparam [ADDR_W-1:0] ADDR_STATE = 12'h010;
  localparam [ADDR_W-1:0] ADDR_EVENT = 12'h014;
  localparam [ADDR_W-1:0] ADDR_ORBIT = 12'h018;
  localparam [ADDR_W-1:0] ADDR_ERR = 12'h01c;
  localparam [ADDR_W-1:0] ADDR_VERSION = 12'h020;
  localparam [ADDR_W-1:0] ADDR_PHI_CTR = 12'h100;
  localparam [ADDR_W-1:0] ADDR_CONE_LINK = 12'h104;
  localparam [ADDR_W-1:0] ADDR_CONE_PUPPI = 12'h108;
  localparam [ADDR_W-1:0] ADDR_Z0_WIN = 12'h10c;
  localparam [ADDR_W-1:0] ADDR_Z0_DEF = 12'h110;
  localparam [ADDR_W-1:0] ADDR_EM_THR = 12'h114;
  localparam [ADDR_W-1:0] ADDR_ETA_FWD = 12'h118;
  localparam [ADDR_W-1:0] ADDR_C_MED = 12'h11c;
  localparam [ADDR_W-1:0] ADDR_C_IRMS = 12'h120;
  localparam [ADDR_W-1:0] ADDR_C_PTCUT = 12'h124;
  localparam [ADDR_W-1:0] ADDR_F_MED = 12'h128;
  localparam [ADDR_W-1:0] ADDR_F_IRMS = 12'h12c;
  localparam [ADDR_W-1:0] ADDR_F_PTCUT = 12'h130;
  localparam [ADDR_W-1:0] ADDR_ORBIT_LEN = 12'h134;
  localparam [ADDR_W-1:0] ADDR_RES = 12'h140;
  localparam [ADDR_W-1:0] ADDR_CDF = 12'h180;
  localparam [ADDR_W-1:0] ADDR_COUNT = 12'h200;
  localparam [ADDR_W-1:0] ADDR_RES_END = ADDR_RES + BYTES * `TQ_RES_N;
  localparam [ADDR_W-1:0] ADDR_CDF_END = ADDR_CDF + BYTES * `TQ_CDF_N;
  localparam [ADDR_W-1:0] ADDR_COUNT_END = ADDR_COUNT + BYTES * STAT_N;

  localparam [DATA_W-1:0] ID_VALUE = 32'h5451_5046;  // "TQPF"
  localparam [DATA_W-1:0] LATENCY_VALUE = `TQ_LATENCY;
  localparam [BYTE_W-1:0] VERSION_MAJOR = `TQ_VERSION_MAJOR;
  localparam [BYTE_W-1:0] VERSION_MINOR = `TQ_VERSION_MINOR;

  // fields
  localparam CTRL_COMMIT = 0;
  localparam CTRL_RESYNC = 1;
  localparam CTRL_CLEAR = 2;
  localparam STATE_EPOCH = 0;
  localparam STATE_ALIGNED = 1;
  localparam MINOR_LSB = 0;
  localparam MAJOR_LSB = 8;
  localparam PHI_W = `TQ_GPHI_W;
  localparam CONE_W = `TQ_CONE_W;
  localparam LINK_HAD_LSB = 0;
  localparam LINK_EM_LSB = 8;
  localparam LINK_MU_LSB = 16;
  localparam PUPPI_MIN_LSB = 0;
  localparam PUPPI_MAX_LSB = 8;
  localparam EM_THR_W = `TQ_PT_W;
  localparam Z0_W = `TQ_Z0_W;
  localparam ETA_FWD_W = `TQ_GETA_W - 1;
  localparam MED_W = `TQ_ALPHA_W;
  localparam IRMS_W = 8;
  localparam PTCUT_W = `TQ_PT_W;
  localparam OLEN_W = `TQ_ORBIT_LEN_W;
  localparam RES_W = `TQ_RES_EW;
  localparam CDF_W = `TQ_CDF_EW;
  localparam RES_IDX_W = 4;
  localparam CDF_IDX_W = 5;
  localparam CNT_IDX_W = 5;

  // single staging registers, one write select each
  localparam ST_PHI_CTR = 0;
  localparam ST_CONE_LINK = 1;
  localparam ST_CONE_PUPPI = 2;
  localparam ST_Z0_WIN = 3;
  localparam ST_Z0_DEF = 4;
  localparam ST_EM_THR = 5;
  localparam ST_ETA_FWD = 6;
  localparam ST_C_MED = 7;
  localparam ST_C_IRMS = 8;
  localparam ST_C_PTCUT = 9;
  localparam ST_F_MED = 10;
  localparam ST_F_IRMS = 11;
  localparam ST_F_PTCUT = 12;
  localparam ST_ORBIT_LEN = 13;
  localparam ST_N = 14;

  // cone limits
  localparam SUM_W = 10;
  localparam [SUM_W-1:0] CONE_MAX = `TQ_MARGIN;
  localparam [CONE_W-1:0] PMIN_MIN = 1;
  localparam [OLEN_W-1:0] OLEN_MIN = `TQ_ORBIT_LEN_MIN;

  reg  [`TQ_CFG_W-1:0] stage_reg;
  reg                  commit_reg;
  reg  [   PORT_W-1:0] ref_port_reg;
  reg                  resync_reg;

  // ===========================================================================
  // Address decode
  // ===========================================================================
  // the byte offset within a word is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   ADDR_W-1:0] paddr_word = paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   ADDR_W-1:0] addr = {paddr_word[ADDR_W-1:OFFSET_W], {OFFSET_W{1'b0}}};
  wire                 in_res = (addr >= ADDR_RES) & (addr < ADDR_RES_END);
  wire                 in_cdf = (addr >= ADDR_CDF) & (addr < ADDR_CDF_END);
  wire                 in_count = (addr >= ADDR_COUNT) & (addr < ADDR_COUNT_END);

  // Every table base is aligned to a power of two above its length, so the
  // entry index is a plain slice of the address.
  wire [RES_IDX_W-1:0] res_index = addr[OFFSET_W+:RES_IDX_W];
  wire [CDF_IDX_W-1:0] cdf_index = addr[OFFSET_W+:CDF_IDX_W];
  wire [CNT_IDX_W-1:0] count_index = addr[OFFSET_W+:CNT_IDX_W];

  // ===========================================================================
  // Read image
  // ===========================================================================
  reg  [   DATA_W-1:0] image;
  reg                  mapped;
  reg                  read_only;
  reg                  staged;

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
      ADDR_ERR:      image[STAT_N-1:0] = sticky;
      ADDR_VERSION: begin
        image[MAJOR_LSB+:BYTE_W] = VERSION_MAJOR;
        image[MINOR_LSB+:BYTE_W] = VERSION_MINOR;
        read_only                = 1'b1;
      end
      ADDR_PHI_CTR: begin
        image[PHI_W-1:0] = stage_reg[`TQ_CFG_PHI_CTR];
        staged           = 1'b1;
      end
      ADDR_CONE_LINK: begin
        image[LINK_HAD_LSB+:CONE_W] = stage_reg[`TQ_CFG_R_HAD];
        image[LINK_EM_LSB+:CONE_W]  = stage_reg[`TQ_CFG_R_EM];
        image[LINK_MU_LSB+:CONE_W]  = stage_reg[`TQ_CFG_R_MU];
        staged                      = 1'b1;
      end
      ADDR_CONE_PUPPI: begin
        image[PUPPI_MIN_LSB+:CONE_W] = stage_reg[`TQ_CFG_R_PMIN];
        image[PUPPI_MAX_LSB+:CONE_W] = stage_reg[`TQ_CFG_R_PMAX];
        staged                       = 1'b1;
      end
      ADDR_Z0_WIN: begin
        image[Z0_W-1:0] = stage_reg[`TQ_CFG_Z0_WIN];
        staged          = 1'b1;
      end
      ADDR_Z0_DEF: begin
        image[Z0_W-1:0] = stage_reg[`TQ_CFG_Z0_DEF];
        staged          = 1'b1;
      end
      ADDR_EM_THR: begin
        image[EM_THR_W-1:0] = stage_reg[`TQ_CFG_EM_THR];
        staged              = 1'b1;
      end
      ADDR_ETA_FWD: begin
        image[ETA_FWD_W-1:0] = stage_reg[`TQ_CFG_ETA_FWD];
        staged               = 1'b1;
      end
      ADDR_C_MED: begin
        image[MED_W-1:0] = stage_reg[`TQ_CFG_C_MED];
        staged           = 1'b1;
      end
      ADDR_C_IRMS: begin
        image[IRMS_W-1:0] = stage_reg[`TQ_CFG_C_IRMS];
        staged            = 1'b1;
      end
      ADDR_C_PTCUT: begin
        image[PTCUT_W-1:0] = stage_reg[`TQ_CFG_C_PTCUT];
        staged             = 1'b1;
      end
      ADDR_F_MED: begin
        image[MED_W-1:0] = stage_reg[`TQ_CFG_F_MED];
        staged           = 1'b1;
      end
      ADDR_F_IRMS: begin
        image[IRMS_W-1:0] = stage_reg[`TQ_CFG_F_IRMS];
        staged            = 1'b1;
      end
      ADDR_F_PTCUT: begin
        image[PTCUT_W-1:0] = stage_reg[`TQ_CFG_F_PTCUT];
        staged             = 1'b1;
      end
      ADDR_ORBIT_LEN: begin
        image[OLEN_W-1:0] = stage_reg[`TQ_CFG_ORBIT_LEN];
        staged            = 1'b1;
      end
      default: begin
        if (in_res) begin
          image[RES_W-1:0] = stage_reg[`TQ_CFG_RES(res_index)];
          staged           = 1'b1;
        end else if (in_cdf) begin
          image[CDF_W-1:0] = stage_reg[`TQ_CFG_CDF(cdf_index)];
          staged           = 1'b1;
        end else if (in_count) begin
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

  // cone radii as they would stand after the write
  wire to_link = addr == ADDR_CONE_LINK;
  wire to_puppi = addr == ADDR_CONE_PUPPI;
  wire to_olen = addr == ADDR_ORBIT_LEN;

  wire [CONE_W-1:0] r_had = to_link ? merged[LINK_HAD_LSB+:CONE_W] : stage_reg[`TQ_CFG_R_HAD];
  wire [CONE_W-1:0] r_em = to_link ? merged[LINK_EM_LSB+:CONE_W] : stage_reg[`TQ_CFG_R_EM];
  wire [CONE_W-1:0] r_mu = to_link ? merged[LINK_MU_LSB+:CONE_W] : stage_reg[`TQ_CFG_R_MU];
  wire [CONE_W-1:0] r_pmin = to_puppi ? merged[PUPPI_MIN_LSB+:CONE_W] : stage_reg[`TQ_CFG_R_PMIN];
  wire [CONE_W-1:0] r_pmax = to_puppi ? merged[PUPPI_MAX_LSB+:CONE_W] : stage_reg[`TQ_CFG_R_PMAX];

  wire [SUM_W-1:0] had = {{(SUM_W - CONE_W) {1'b0}}, r_had};
  wire [SUM_W-1:0] em = {{(SUM_W - CONE_W) {1'b0}}, r_em};
  wire [SUM_W-1:0] mu = {{(SUM_W - CONE_W) {1'b0}}, r_mu};
  wire [SUM_W-1:0] pmax = {{(SUM_W - CONE_W) {1'b0}}, r_pmax};

  wire              cones_ok = ((had << 1) <= CONE_MAX) &
                               (had + (mu << 1) <= CONE_MAX) &
                               (had + (em << 1) + em <= CONE_MAX) &
                               (had + (em << 1) + (mu << 1) <= CONE_MAX) &
                               (pmax <= CONE_MAX) &
                               (r_pmin >= PMIN_MIN) &
                               (r_pmin <= r_pmax);
  wire olen_ok = merged[OLEN_W-1:0] >= OLEN_MIN;
  wire refused = ((to_link | to_puppi) & ~cones_ok) | (to_olen & ~olen_ok);

  // ===========================================================================
  // Write selects
  // ===========================================================================
  wire [ST_N-1:0] st_hit;
  wire [`TQ_RES_N-1:0] res_hit;
  wire [`TQ_CDF_N-1:0] cdf_hit;
  wire [STAT_N-1:0] count_hit;
  wire w1c = (addr == ADDR_ERR) | in_count;

  assign st_hit[ST_PHI_CTR]    = addr == ADDR_PHI_CTR;
  assign st_hit[ST_CONE_LINK]  = to_link;
  assign st_hit[ST_CONE_PUPPI] = to_puppi;
  assign st_hit[ST_Z0_WIN]     = addr == ADDR_Z0_WIN;
  assign st_hit[ST_Z0_DEF]     = addr == ADDR_Z0_DEF;
  assign st_hit[ST_EM_THR]     = addr == ADDR_EM_THR;
  assign st_hit[ST_ETA_FWD]    = addr == ADDR_ETA_FWD;
  assign st_hit[ST_C_MED]      = addr == ADDR_C_MED;
  assign st_hit[ST_C_IRMS]     = addr == ADDR_C_IRMS;
  assign st_hit[ST_C_PTCUT]    = addr == ADDR_C_PTCUT;
  assign st_hit[ST_F_MED]      = addr == ADDR_F_MED;
  assign st_hit[ST_F_IRMS]     = addr == ADDR_F_IRMS;
  assign st_hit[ST_F_PTCUT]    = addr == ADDR_F_PTCUT;
  assign st_hit[ST_ORBIT_LEN]  = to_olen;

  genvar i;
  generate
    for (i = 0; i < `TQ_RES_N; i = i + 1) begin : g_res_hit
      assign res_hit[i] = in_res & (res_index == i);
    end
    for (i = 0; i < `TQ_CDF_N; i = i + 1) begin : g_cdf_hit
      assign cdf_hit[i] = in_cdf & (cdf_index == i);
    end
    for (i = 0; i < STAT_N; i = i + 1) begin : g_count_hit
      assign count_hit[i] = in_count & (count_index == i);
    end
  endgenerate

  // ===========================================================================
  // Access phase
  // ===========================================================================
  // The first access cycle registers the data, the checks and a one-hot
  // write select, so the completing cycle decodes nothing from the bus.
  reg                  ready_reg;
  reg                  write_reg;
  reg  [   DATA_W-1:0] data_reg;
  reg                  error_reg;
  reg                  staged_reg;
  reg  [     ST_N-1:0] st_sel_reg;
  reg  [`TQ_RES_N-1:0] res_sel_reg;
  reg  [`TQ_CDF_N-1:0] cdf_sel_reg;
  reg  [   STAT_N-1:0] count_sel_reg;
  reg                  ctrl_sel_reg;
  reg                  ref_sel_reg;
  reg                  err_sel_reg;
  wire                 first = psel & penable & ~ready_reg;
  wire                 count_write = pwrite & pstrb[0] & pwdata[0];

  always @(posedge clk) begin
    if (!presetn) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= first;
    end
  end

  always @(posedge clk) begin
    write_reg     <= pwrite;
    data_reg      <= ~pwrite ? image : w1c ? ones : merged;
    error_reg     <= ~mapped | (pwrite & (read_only | refused));
    staged_reg    <= pwrite & staged;
    st_sel_reg    <= {ST_N{pwrite}} & st_hit;
    res_sel_reg   <= {`TQ_RES_N{pwrite}} & res_hit;
    cdf_sel_reg   <= {`TQ_CDF_N{pwrite}} & cdf_hit;
    count_sel_reg <= {STAT_N{count_write}} & count_hit;
    ctrl_sel_reg  <= pwrite & pstrb[0] & (addr == ADDR_CTRL);
    ref_sel_reg   <= pwrite & (addr == ADDR_REF_PORT);
    err_sel_reg   <= pwrite & (addr == ADDR_ERR);
  end

  // COMMIT is looked at on the completing cycle, so a staging write after a
  // snapshot that cleared it goes through.
  wire done = ready_reg & presetn;
  wire fail = error_reg | (staged_reg & commit_reg);

  // presetn is left out of the write enable because every register written
  // below takes presetn as its own reset.
  wire write_ok = ready_reg & ~fail;

  assign pready  = done;
  assign pslverr = done & fail;
  assign prdata  = {DATA_W{done & ~write_reg}} & data_reg;

  // ===========================================================================
  // Register writes
  // ===========================================================================
  wire    [     ST_N-1:0] st_write = {ST_N{write_ok}} & st_sel_reg;
  wire    [`TQ_RES_N-1:0] res_write = {`TQ_RES_N{write_ok}} & res_sel_reg;
  wire    [`TQ_CDF_N-1:0] cdf_write = {`TQ_CDF_N{write_ok}} & cdf_sel_reg;
  wire                    to_ctrl = write_ok & ctrl_sel_reg;
  integer                 k;

  always @(posedge clk) begin
    if (!presetn) begin
      stage_reg <= cfg_default;
    end else begin
      if (st_write[ST_PHI_CTR]) begin
        stage_reg[`TQ_CFG_PHI_CTR] <= data_reg[PHI_W-1:0];
      end
      if (st_write[ST_CONE_LINK]) begin
        stage_reg[`TQ_CFG_R_HAD] <= data_reg[LINK_HAD_LSB+:CONE_W];
        stage_reg[`TQ_CFG_R_EM]  <= data_reg[LINK_EM_LSB+:CONE_W];
        stage_reg[`TQ_CFG_R_MU]  <= data_reg[LINK_MU_LSB+:CONE_W];
      end
      if (st_write[ST_CONE_PUPPI]) begin
        stage_reg[`TQ_CFG_R_PMIN] <= data_reg[PUPPI_MIN_LSB+:CONE_W];
        stage_reg[`TQ_CFG_R_PMAX] <= data_reg[PUPPI_MAX_LSB+:CONE_W];
      end
      if (st_write[ST_Z0_WIN]) begin
        stage_reg[`TQ_CFG_Z0_WIN] <= data_reg[Z0_W-1:0];
      end
      if (st_write[ST_Z0_DEF]) begin
        stage_reg[`TQ_CFG_Z0_DEF] <= data_reg[Z0_W-1:0];
      end
      if (st_write[ST_EM_THR]) begin
        stage_reg[`TQ_CFG_EM_THR] <= data_reg[EM_THR_W-1:0];
      end
      if (st_write[ST_ETA_FWD]) begin
        stage_reg[`TQ_CFG_ETA_FWD] <= data_reg[ETA_FWD_W-1:0];
      end
      if (st_write[ST_C_MED]) begin
        stage_reg[`TQ_CFG_C_MED] <= data_reg[MED_W-1:0];
      end
      if (st_write[ST_C_IRMS]) begin
        stage_reg[`TQ_CFG_C_IRMS] <= data_reg[IRMS_W-1:0];
      end
      if (st_write[ST_C_PTCUT]) begin
        stage_reg[`TQ_CFG_C_PTCUT] <= data_reg[PTCUT_W-1:0];
      end
      if (st_write[ST_F_MED]) begin
        stage_reg[`TQ_CFG_F_MED] <= data_reg[MED_W-1:0];
      end
      if (st_write[ST_F_IRMS]) begin
        stage_reg[`TQ_CFG_F_IRMS] <= data_reg[IRMS_W-1:0];
      end
      if (st_write[ST_F_PTCUT]) begin
        stage_reg[`TQ_CFG_F_PTCUT] <= data_reg[PTCUT_W-1:0];
      end
      if (st_write[ST_ORBIT_LEN]) begin
        stage_reg[`TQ_CFG_ORBIT_LEN] <= data_reg[OLEN_W-1:0];
      end
      for (k = 0; k < `TQ_RES_N; k = k + 1) begin
        if (res_write[k]) begin
          stage_reg[`TQ_CFG_RES(k)] <= data_reg[RES_W-1:0];
        end
      end
      for (k = 0; k < `TQ_CDF_N; k = k + 1) begin
        if (cdf_write[k]) begin
          stage_reg[`TQ_CFG_CDF(k)] <= data_reg[CDF_W-1:0];
        end
      end
    end
  end

  // A COMMIT write on the snapshot cycle lands after the snapshot, so it
  // waits for the next orbit start.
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
  // An ERR write holds only the selected bytes of pwdata in data_reg, not the
  // merged value.
  assign count_clear  = {STAT_N{write_ok}} & count_sel_reg;
  assign sticky_clear = {STAT_N{write_ok & err_sel_reg}} & data_reg[STAT_N-1:0];
  assign clear_all    = to_ctrl & data_reg[CTRL_CLEAR];

  assign stage        = stage_reg;
  assign commit       = commit_reg;
  assign ref_port     = ref_port_reg;
  assign resync       = resync_reg;

endmodule
