// =============================================================================
// tq_ctrl_regs.v : APB register file and configuration staging
// =============================================================================
`include "tq_defs.vh"

module tq_ctrl_regs #(
    parameter STAT_N = 26,
    parameter CNT_W  = 32
) (
    input  wire                    clk,
    input  wire                    presetn,
    input  wire                    psel,
    input  wire                    penable,
    input  wire                    pwrite,
    input  wire [            11:0] paddr,
    input  wire [            31:0] pwdata,
    input  wire [             3:0] pstrb,
    output wire [            31:0] prdata,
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
    output wire [             2:0] ref_port,
    output wire                    resync,
    output wire                    clear_all,
    output wire [      STAT_N-1:0] count_clear,
    output wire [      STAT_N-1:0] sticky_clear
);

  // ===========================================================================
  // Register map
  // ===========================================================================
  localparam ADDR_W = 12;
  localparam DATA_W = 32;
  localparam BYTES = DATA_W / 8;

  localparam [ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam [ADDR_W-1:0] ADDR_LATENCY = 12'h004;
  localparam [ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam [ADDR_W-1:0] ADDR_REF_PORT = 12'h00c;
  localparam [ADDR_W-1:0] ADDR_STATE = 12'h010;
  localparam [ADDR_W-1:0] ADDR_EVENT = 12'h014;
  localparam [ADDR_W-1:0] ADDR_ORBIT = 12'h018;
  localparam [ADDR_W-1:0] ADDR_ERR = 12'h01c;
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

  // fields
  localparam CTRL_COMMIT = 0;
  localparam CTRL_RESYNC = 1;
  localparam CTRL_CLEAR = 2;
  localparam STATE_EPOCH = 0;
  localparam STATE_ALIGNED = 1;
  localparam REF_W = 3;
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

  // cone limits
  localparam SUM_W = 10;
  localparam [SUM_W-1:0] CONE_MAX = `TQ_MARGIN;
  localparam [CONE_W-1:0] PMIN_MIN = 1;
  localparam [OLEN_W-1:0] OLEN_MIN = `TQ_ORBIT_LEN_MIN;

  reg  [`TQ_CFG_W-1:0] stage_reg;
  reg                  commit_reg;
  reg  [    REF_W-1:0] ref_port_reg;
  reg                  resync_reg;

  // ===========================================================================
  // Address decode
  // ===========================================================================
  // the byte offset within a word is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   ADDR_W-1:0] paddr_word = paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   ADDR_W-1:0] addr = {paddr_word[ADDR_W-1:2], 2'b00};
  wire                 in_res = (addr >= ADDR_RES) & (addr < ADDR_RES_END);
  wire                 in_cdf = (addr >= ADDR_CDF) & (addr < ADDR_CDF_END);
  wire                 in_count = (addr >= ADDR_COUNT) & (addr < ADDR_COUNT_END);

  // Every table base is aligned to a power of two above its length, so the
  // entry index is a plain slice of the address.
  wire [RES_IDX_W-1:0] res_index = addr[2+:RES_IDX_W];
  wire [CDF_IDX_W-1:0] cdf_index = addr[2+:CDF_IDX_W];
  wire [CNT_IDX_W-1:0] count_index = addr[2+:CNT_IDX_W];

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
      ADDR_REF_PORT: image[REF_W-1:0] = ref_port_reg;
      ADDR_STATE: begin
        image[STATE_EPOCH]   = epoch;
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

  genvar b;
  generate
    for (b = 0; b < BYTES; b = b + 1) begin : g_byte
      assign byte_mask[b*8+:8] = {8{pstrb[b]}};
    end
  endgenerate

  assign merged = (image & ~byte_mask) | (pwdata & byte_mask);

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
  // Access phase
  // ===========================================================================
  // The first access cycle registers the decode and the data, the second
  // completes.  Writes take effect at the end of the completing cycle.
  reg ready_reg;
  reg [DATA_W-1:0] data_reg;
  reg error_reg;
  reg staged_reg;
  wire first = psel & penable & ~ready_reg;

  always @(posedge clk) begin
    if (!presetn) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= first;
    end
  end

  always @(posedge clk) begin
    data_reg   <= pwrite ? merged : image;
    error_reg  <= ~mapped | (pwrite & (read_only | refused));
    staged_reg <= staged;
  end

  // COMMIT is looked at on the completing cycle, so a staging write after a
  // snapshot that cleared it goes through.
  wire done = ready_reg & presetn;
  wire fail = error_reg | (pwrite & staged_reg & commit_reg);
  wire write_ok = done & pwrite & ~fail;

  assign pready  = done;
  assign pslverr = done & fail;
  assign prdata  = {DATA_W{done & ~pwrite}} & data_reg;

  // ===========================================================================
  // Register writes
  // ===========================================================================
  wire [STAT_N-1:0] ones = pwdata[STAT_N-1:0] & byte_mask[STAT_N-1:0];
  wire to_ctrl = write_ok & (addr == ADDR_CTRL) & pstrb[0];

  always @(posedge clk) begin
    if (!presetn) begin
      stage_reg <= cfg_default;
    end else if (write_ok) begin
      case (addr)
        ADDR_PHI_CTR: stage_reg[`TQ_CFG_PHI_CTR] <= data_reg[PHI_W-1:0];
        ADDR_CONE_LINK: begin
          stage_reg[`TQ_CFG_R_HAD] <= data_reg[LINK_HAD_LSB+:CONE_W];
          stage_reg[`TQ_CFG_R_EM]  <= data_reg[LINK_EM_LSB+:CONE_W];
          stage_reg[`TQ_CFG_R_MU]  <= data_reg[LINK_MU_LSB+:CONE_W];
        end
        ADDR_CONE_PUPPI: begin
          stage_reg[`TQ_CFG_R_PMIN] <= data_reg[PUPPI_MIN_LSB+:CONE_W];
          stage_reg[`TQ_CFG_R_PMAX] <= data_reg[PUPPI_MAX_LSB+:CONE_W];
        end
        ADDR_Z0_WIN: stage_reg[`TQ_CFG_Z0_WIN] <= data_reg[Z0_W-1:0];
        ADDR_Z0_DEF: stage_reg[`TQ_CFG_Z0_DEF] <= data_reg[Z0_W-1:0];
        ADDR_EM_THR: stage_reg[`TQ_CFG_EM_THR] <= data_reg[EM_THR_W-1:0];
        ADDR_ETA_FWD: stage_reg[`TQ_CFG_ETA_FWD] <= data_reg[ETA_FWD_W-1:0];
        ADDR_C_MED: stage_reg[`TQ_CFG_C_MED] <= data_reg[MED_W-1:0];
        ADDR_C_IRMS: stage_reg[`TQ_CFG_C_IRMS] <= data_reg[IRMS_W-1:0];
        ADDR_C_PTCUT: stage_reg[`TQ_CFG_C_PTCUT] <= data_reg[PTCUT_W-1:0];
        ADDR_F_MED: stage_reg[`TQ_CFG_F_MED] <= data_reg[MED_W-1:0];
        ADDR_F_IRMS: stage_reg[`TQ_CFG_F_IRMS] <= data_reg[IRMS_W-1:0];
        ADDR_F_PTCUT: stage_reg[`TQ_CFG_F_PTCUT] <= data_reg[PTCUT_W-1:0];
        ADDR_ORBIT_LEN: stage_reg[`TQ_CFG_ORBIT_LEN] <= data_reg[OLEN_W-1:0];
        default: begin
          if (in_res) begin
            stage_reg[`TQ_CFG_RES(res_index)] <= data_reg[RES_W-1:0];
          end
          if (in_cdf) begin
            stage_reg[`TQ_CFG_CDF(cdf_index)] <= data_reg[CDF_W-1:0];
          end
        end
      endcase
    end
  end

  // A COMMIT write on the snapshot cycle lands after the snapshot, so it
  // waits for the next orbit start.
  always @(posedge clk) begin
    if (!presetn) begin
      commit_reg   <= 1'b0;
      ref_port_reg <= {REF_W{1'b0}};
      resync_reg   <= 1'b0;
    end else begin
      if (to_ctrl) begin
        commit_reg <= pwdata[CTRL_COMMIT];
      end else if (snapshot) begin
        commit_reg <= 1'b0;
      end
      if (write_ok & (addr == ADDR_REF_PORT)) begin
        ref_port_reg <= data_reg[REF_W-1:0];
      end
      resync_reg <= to_ctrl & pwdata[CTRL_RESYNC];
    end
  end

  // ===========================================================================
  // Status clears
  // ===========================================================================
  genvar i;
  generate
    for (i = 0; i < STAT_N; i = i + 1) begin : g_clear
      assign count_clear[i] = write_ok & in_count & (count_index == i) & ones[0];
    end
  endgenerate

  assign sticky_clear = {STAT_N{write_ok & (addr == ADDR_ERR)}} & ones[STAT_N-1:0];
  assign clear_all    = to_ctrl & pwdata[CTRL_CLEAR];

  assign stage        = stage_reg;
  assign commit       = commit_reg;
  assign ref_port     = ref_port_reg;
  assign resync       = resync_reg;

endmodule
