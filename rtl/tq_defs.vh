// =============================================================================
// tq_defs.vh : shared widths, records, geometry and schedule
// =============================================================================
`ifndef TQ_DEFS_VH
`define TQ_DEFS_VH

// -----------------------------------------------------------------------------
// Release
// -----------------------------------------------------------------------------
`define TQ_VERSION_MAJOR   8'd1
`define TQ_VERSION_MINOR   8'd0

// -----------------------------------------------------------------------------
// Capacities
// -----------------------------------------------------------------------------
`define TQ_NREG            6
`ifndef TQ_NTRK
`define TQ_NTRK            22
`endif
`ifndef TQ_NHAD
`define TQ_NHAD            15
`endif
`ifndef TQ_NEM
`define TQ_NEM             12
`endif
`ifndef TQ_NMU
`define TQ_NMU             2
`endif
// charged and neutral slots follow the track and cluster capacities
`ifndef TQ_NCH
`define TQ_NCH             22
`endif
`ifndef TQ_NNE
`define TQ_NNE             27
`endif
`define TQ_NOUT            18
// full-size slot counts, which fix the output ranking schedule
`define TQ_NCH_FULL        22
`define TQ_NNE_FULL        27
`define TQ_NPORT           8
`define TQ_NTRK_LINK       3
`define TQ_NHAD_LINK       2
`define TQ_NEM_LINK        2
`define TQ_NMU_LINK        1

// port index on the alignment reference selector and in per-port status
`define TQ_PORT_TRK0       0
`define TQ_PORT_TRK1       1
`define TQ_PORT_TRK2       2
`define TQ_PORT_HAD0       3
`define TQ_PORT_HAD1       4
`define TQ_PORT_EM0        5
`define TQ_PORT_EM1        6
`define TQ_PORT_MU         7

// -----------------------------------------------------------------------------
// Scalar widths
// -----------------------------------------------------------------------------
`define TQ_PT_W            14
`define TQ_GETA_W          12
`define TQ_GPHI_W          11
`define TQ_LOC_W           10
`define TQ_Z0_W            10
`define TQ_BX_W            12
`define TQ_ID_W            3
`define TQ_W_W             8
`define TQ_CONE_W          7
`define TQ_REGION_W        3
`define TQ_PPROT_W         3
`define TQ_DROP_W          10
`define TQ_OOS_W           4
`define TQ_TRUNC_W         6
`define TQ_TAG_W           9
`define TQ_EVNUM_W         32
`define TQ_ORBIT_LEN_W     10
`define TQ_DR2_W           15
`define TQ_PT_MAX          14'h3fff

// event tag: event number low bits and the configuration epoch
`define TQ_TAG_EV          7:0
`define TQ_TAG_EPOCH       8

// -----------------------------------------------------------------------------
// Link words (64 bits)
// -----------------------------------------------------------------------------
// header beat, tuser set
`define TQ_HDR_BX          11:0
`define TQ_HDR_ORBIT       12
// object beat
`define TQ_OBJ_PT          13:0
`define TQ_OBJ_ETA         25:14
`define TQ_OBJ_PHI         36:26
`define TQ_OBJ_Z0          46:37
// vertex word
`define TQ_VTX_BX          11:0
`define TQ_VTX_Z0          21:12

// -----------------------------------------------------------------------------
// Output words (64 bits)
// -----------------------------------------------------------------------------
// header beat, tuser set
`define TQ_OHDR_BX         11:0
`define TQ_OHDR_ORBIT      12
`define TQ_OHDR_VTX_MISS   13
`define TQ_OHDR_IN_TRUNC   14
`define TQ_OHDR_LINK_ERR   15
`define TQ_OHDR_EPOCH      16
`define TQ_OHDR_Z0         26:17
`define TQ_OHDR_EVNUM      63:32
// candidate beat; a null word is all zero
`define TQ_OUT_PT          13:0
`define TQ_OUT_ETA         25:14
`define TQ_OUT_PHI         36:26
`define TQ_OUT_ID          39:37
`define TQ_OUT_WEIGHT      47:40
`define TQ_OUT_VTX         48
`define TQ_OUT_Z0          58:49

// candidate identifiers
`define TQ_ID_CH_HAD       3'd1
`define TQ_ID_ELECTRON     3'd2
`define TQ_ID_MUON         3'd3
`define TQ_ID_NE_HAD       3'd4
`define TQ_ID_PHOTON       3'd5

// -----------------------------------------------------------------------------
// Datapath records (region-local coordinates)
// -----------------------------------------------------------------------------
// track
`define TQ_TRK_W           45
`define TQ_TRK_PT          13:0
`define TQ_TRK_ETA         23:14
`define TQ_TRK_PHI         33:24
`define TQ_TRK_Z0          43:34
`define TQ_TRK_CORE        44
// hadronic, EM cluster and muon
`define TQ_CL_W            35
`define TQ_CL_PT           13:0
`define TQ_CL_ETA          23:14
`define TQ_CL_PHI          33:24
`define TQ_CL_CORE         34
// charged candidate
`define TQ_CH_W            50
`define TQ_CH_PT           13:0
`define TQ_CH_ETA          23:14
`define TQ_CH_PHI          33:24
`define TQ_CH_Z0           43:34
`define TQ_CH_CORE         44
`define TQ_CH_ID           47:45
`define TQ_CH_VALID        48
`define TQ_CH_VTX          49
// neutral candidate; pt is the residual up to tq_puppi, the weighted pT after
`define TQ_NE_W            47
`define TQ_NE_PT           13:0
`define TQ_NE_ETA          23:14
`define TQ_NE_PHI          33:24
`define TQ_NE_CORE         34
`define TQ_NE_ID           37:35
`define TQ_NE_VALID        38
`define TQ_NE_WEIGHT       46:39

// region bundle sizes
`define TQ_TRK_BUS_W       (`TQ_NTRK * `TQ_TRK_W)
`define TQ_HAD_BUS_W       (`TQ_NHAD * `TQ_CL_W)
`define TQ_EM_BUS_W        (`TQ_NEM * `TQ_CL_W)
`define TQ_MU_BUS_W        (`TQ_NMU * `TQ_CL_W)
`define TQ_CH_BUS_W        (`TQ_NCH * `TQ_CH_W)
`define TQ_NE_BUS_W        (`TQ_NNE * `TQ_NE_W)

// -----------------------------------------------------------------------------
// Geometry (LSB pi/720)
// -----------------------------------------------------------------------------
`define TQ_PHI_PERIOD      1440
`define TQ_PHI_HALF        720
`define TQ_ETA_CTR0        (-288)
`define TQ_ETA_CTR1        288
`define TQ_PHI_OFS0        (-160)
`define TQ_PHI_OFS1        0
`define TQ_PHI_OFS2        160
`define TQ_CORE_HALF_ETA   288
`define TQ_CORE_HALF_PHI   80
`define TQ_MARGIN          72
`define TQ_EXT_HALF_ETA    360
`define TQ_EXT_HALF_PHI    152
`define TQ_DR_CLAMP        127
`define TQ_RES_IDX_SHIFT   6

// -----------------------------------------------------------------------------
// Schedule, in cycles after the input header beat (region r adds 8r)
// -----------------------------------------------------------------------------
`define TQ_FRAME           48
`define TQ_REGION_CYC      8
`define TQ_T_ING_HDR       1
`define TQ_T_ING_EVT       51
`define TQ_T_RB_RD         52
`define TQ_T_LINK_IN       53
`define TQ_T_VTX_LAST      72
`define TQ_T_VTX_FREEZE    74
`define TQ_T_VTX_IN        79
`define TQ_T_VTX_REL       80
`define TQ_T_PUPPI_IN      81
`define TQ_T_OUT_IN        117
`define TQ_T_OUT_HDR_REQ   132
`define TQ_LATENCY         133
`define TQ_BX_STEP         6
`define TQ_ORBIT_LEN_MIN   4
`define TQ_ORBIT_LEN_DEF   594

// -----------------------------------------------------------------------------
// Configuration snapshot bank (one bank; tq_ctrl drives two)
// -----------------------------------------------------------------------------
`define TQ_RES_N           16
`define TQ_RES_EW          12
`define TQ_CDF_N           17
`define TQ_CDF_EW          8

`define TQ_CFG_PHI_CTR     10:0
`define TQ_CFG_R_HAD       17:11
`define TQ_CFG_R_EM        24:18
`define TQ_CFG_R_MU        31:25
`define TQ_CFG_R_PMIN      38:32
`define TQ_CFG_R_PMAX      45:39
`define TQ_CFG_EM_THR      59:46
`define TQ_CFG_Z0_WIN      69:60
`define TQ_CFG_Z0_DEF      79:70
`define TQ_CFG_ETA_FWD     90:80
`define TQ_CFG_C_MED       102:91
`define TQ_CFG_C_IRMS      110:103
`define TQ_CFG_C_PTCUT     124:111
`define TQ_CFG_F_MED       136:125
`define TQ_CFG_F_IRMS      144:137
`define TQ_CFG_F_PTCUT     158:145
`define TQ_CFG_ORBIT_LEN   168:159
`define TQ_CFG_RES_LO      169
`define TQ_CFG_RES_HI      360
`define TQ_CFG_CDF_LO      361
`define TQ_CFG_CDF_HI      496
`define TQ_CFG_W           497
// entry i of the resolution LUT and of the CDF table
`define TQ_CFG_RES(i)      (`TQ_CFG_RES_LO + (i) * `TQ_RES_EW) +: `TQ_RES_EW
`define TQ_CFG_CDF(i)      (`TQ_CFG_CDF_LO + (i) * `TQ_CDF_EW) +: `TQ_CDF_EW

// -----------------------------------------------------------------------------
// Configuration defaults
// -----------------------------------------------------------------------------
`define TQ_DEF_PHI_CTR     11'sd0
`define TQ_DEF_R_HAD       7'd24
`define TQ_DEF_R_EM        7'd12
`define TQ_DEF_R_MU        7'd8
`define TQ_DEF_R_PMIN      7'd2
`define TQ_DEF_R_PMAX      7'd64
`define TQ_DEF_EM_THR      14'd8
`define TQ_DEF_Z0_WIN      10'd20
`define TQ_DEF_Z0_DEF      10'sd0
`define TQ_DEF_ETA_FWD     11'd500
`define TQ_DEF_C_MED       12'sd64
`define TQ_DEF_C_IRMS      8'd32
`define TQ_DEF_C_PTCUT     14'd4
`define TQ_DEF_F_MED       12'sd64
`define TQ_DEF_F_IRMS      8'd32
`define TQ_DEF_F_PTCUT     14'd8
// resolution LUT entry i is RES_BASE + RES_STEP * i
`define TQ_DEF_RES_BASE    8
`define TQ_DEF_RES_STEP    10

// -----------------------------------------------------------------------------
// tq_puppi number formats
// -----------------------------------------------------------------------------
`define TQ_ACC_W           36
`define TQ_ACC_FRAC        12
`define TQ_ALPHA_W         12
`define TQ_ALPHA_FRAC      6

`endif
