// =============================================================================
// tq_pv_defs.vh : tq_pvfind widths, records and schedule
// =============================================================================
`ifndef TQ_PV_DEFS_VH
`define TQ_PV_DEFS_VH

// -----------------------------------------------------------------------------
// Histogram size
// -----------------------------------------------------------------------------
// A bin spans 2^TQV_BIN_SHIFT z0 LSB of the 1024-LSB range. The layout build
// sets TQV_BIN_SHIFT to 5, which gives 32 bins.
`ifndef TQV_BIN_SHIFT
`define TQV_BIN_SHIFT      2
`endif
`define TQV_Z0_RANGE_W     10
`define TQV_BIN_W          (`TQV_Z0_RANGE_W - `TQV_BIN_SHIFT)
`define TQV_NBIN           (1 << `TQV_BIN_W)
`define TQV_NLINK          3
`define TQV_WIN_MAX        4

// -----------------------------------------------------------------------------
// Scalar widths
// -----------------------------------------------------------------------------
`define TQV_PT_W           14
`define TQV_ETA_W          12
`define TQV_Z0_W           10
`define TQV_WT_W           16
`define TQV_HIST_W         22
`define TQV_PAIR_W         23
`define TQV_WSUM_W         24
`define TQV_NSUM_W         25
`define TQV_Q_W            (`TQV_BIN_SHIFT + 2)
`define TQV_WIN_W          3
`define TQV_PEAK_MIN_W     16
`define TQV_SUM_W          16
`define TQV_BX_W           12
`define TQV_EVNUM_W        32
`define TQV_ORBIT_LEN_W    10
`define TQV_PORT_W         2
`define TQV_SEL_CNT_W      2
`define TQV_PPROT_W        3

// event tag: event number low bits, configuration epoch and the BX latched
// on the event's header cycle
`define TQV_TAG_W          21
`define TQV_TAG_EV         7:0
`define TQV_TAG_EPOCH      8
`define TQV_TAG_BX         20:9

// -----------------------------------------------------------------------------
// Input words, as on tq_pfc's track links
// -----------------------------------------------------------------------------
// header beat
`define TQV_IHDR_BX        11:0
`define TQV_IHDR_ORBIT     12
// track beat
`define TQV_TRK_PT         13:0
`define TQV_TRK_ETA        25:14
`define TQV_TRK_Z0         46:37

// -----------------------------------------------------------------------------
// Vertex word
// -----------------------------------------------------------------------------
`define TQV_VTX_BX         11:0
`define TQV_VTX_Z0         21:12
`define TQV_VTX_SUM        37:22
`define TQV_VTX_USED_W     38

// -----------------------------------------------------------------------------
// Datapath records
// -----------------------------------------------------------------------------
// merged track lane from tq_pv_ingress to tq_pv_hist, one per link
`define TQV_LANE_W         (`TQV_WT_W + `TQV_BIN_W + 1)
`define TQV_LANE_WT        (`TQV_WT_W-1):0
`define TQV_LANE_BIN       (`TQV_WT_W+`TQV_BIN_W-1):`TQV_WT_W
`define TQV_LANE_VALID     (`TQV_WT_W+`TQV_BIN_W)

// -----------------------------------------------------------------------------
// Configuration bank
// -----------------------------------------------------------------------------
`define TQV_CFG_W          69
`define TQV_CFG_PT_MIN     13:0
`define TQV_CFG_PT_MAX     27:14
`define TQV_CFG_ETA_MAX    39:28
`define TQV_CFG_WIN        42:40
`define TQV_CFG_PEAK_MIN   58:43
`define TQV_CFG_ORBIT_LEN  68:59

`define TQV_DEF_PT_MIN     14'd8
`define TQV_DEF_PT_MAX     14'd512
`define TQV_DEF_ETA_MAX    12'd550
`define TQV_DEF_WIN        3'd3
`define TQV_DEF_PEAK_MIN   16'd1
`define TQV_DEF_ORBIT_LEN  10'd594
`define TQV_ORBIT_LEN_MIN  4
`define TQV_WIN_MIN        1
`define TQV_REF_PORT_MAX   2

// -----------------------------------------------------------------------------
// Schedule, in cycles after the input header beat
// -----------------------------------------------------------------------------
// A beat on port cycle c is registered on c + 1, decoded and selected on
// c + 2, merged on c + 3 and added to the fill histogram at the end of c + 3.
`define TQV_FRAME          48
`define TQV_BX_STEP        6
`define TQV_T_ING_HDR      1
`define TQV_T_SEL          2
`define TQV_T_MERGE        3
// the merged lanes of the next header beat
`define TQV_T_COPY         (`TQV_FRAME + `TQV_T_MERGE)
`define TQV_T_PEAK         (`TQV_T_COPY + 1)

// tq_pv_peak stages after TQV_T_PEAK: pair sums, window sums, the maximum
// tree at two levels a cycle, the bin fetch, N, the quotient at two steps a
// cycle and the word register
`define TQV_TREE_CYC       ((`TQV_BIN_W + 1) / 2)
`define TQV_Q_CYC          ((`TQV_Q_W + 1) / 2)
`define TQV_PEAK_DEPTH     (2 + `TQV_TREE_CYC + 2 + `TQV_Q_CYC + 1)
`define TQV_LATENCY        (`TQV_T_PEAK + `TQV_PEAK_DEPTH)

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
`define TQV_ID_VALUE       32'h54515056
`define TQV_VERSION_VALUE  32'h00000100
`define TQV_NCOUNT         9
`define TQV_CNT_ALIGN0     0
`define TQV_CNT_PROTO0     3
`define TQV_CNT_NO_VTX     6
`define TQV_CNT_VTX_SENT   7
`define TQV_CNT_TRK_SEL    8

`endif
