// =============================================================================
// tq_jm_defs.vh : tq_jetmet widths, records and schedule
// =============================================================================
`ifndef TQ_JM_DEFS_VH
`define TQ_JM_DEFS_VH

// -----------------------------------------------------------------------------
// Capacities
// -----------------------------------------------------------------------------
`define TQJ_NREG           6
`define TQJ_NSTREAM        3
`define TQJ_NRANK_FRAME    18
`define TQJ_NJET_FRAME     12
// ranks used per region and jets per event; the layout build lowers both
`ifndef TQJ_NRANK
`define TQJ_NRANK          18
`endif
`ifndef TQJ_NJET
`define TQJ_NJET           12
`endif
`define TQJ_NCAND          (`TQJ_NREG * `TQJ_NRANK)

// -----------------------------------------------------------------------------
// Scalar widths
// -----------------------------------------------------------------------------
`define TQJ_PT_W           14
`define TQJ_ETA_W          12
`define TQJ_PHI_W          11
`define TQJ_W_W            8
`define TQJ_IDX_W          7
`define TQJ_JPT_W          16
`define TQJ_NCONST_W       7
`define TQJ_ITER_W         4
`define TQJ_CONE_W         7
`define TQJ_R2_W           14
`define TQJ_DR_W           8
`define TQJ_DR2_W          16
`define TQJ_BX_W           12
`define TQJ_EVNUM_W        32
`define TQJ_ORBIT_LEN_W    10
`define TQJ_PXY_W          16
`define TQJ_MET_W          16
`define TQJ_SUMET_W        16
`define TQJ_PPROT_W        3
`define TQJ_JPT_MAX        16'hffff

// event tag: event number low bits and the configuration epoch
`define TQJ_TAG_W          9
`define TQJ_TAG_EV         7:0
`define TQJ_TAG_EPOCH      8

// -----------------------------------------------------------------------------
// Input words, as tq_pfc sends them
// -----------------------------------------------------------------------------
// header beat
`define TQJ_IHDR_BX        11:0
`define TQJ_IHDR_ORBIT     12
`define TQJ_IHDR_VTX_MISS  13
`define TQJ_IHDR_IN_TRUNC  14
`define TQJ_IHDR_LINK_ERR  15
// candidate beat
`define TQJ_IN_PT          13:0
`define TQJ_IN_ETA         25:14
`define TQJ_IN_PHI         36:26
`define TQJ_IN_WEIGHT      47:40
// last candidate beat of the frame
`define TQJ_BEAT_LAST      46

// -----------------------------------------------------------------------------
// Output words
// -----------------------------------------------------------------------------
// header beat
`define TQJ_OHDR_BX        11:0
`define TQJ_OHDR_ORBIT     12
`define TQJ_OHDR_VTX_MISS  13
`define TQJ_OHDR_IN_TRUNC  14
`define TQJ_OHDR_LINK_ERR  15
`define TQJ_OHDR_EPOCH     16
`define TQJ_OHDR_PROTO_ERR 17
`define TQJ_OHDR_ALIGN_ERR 18
`define TQJ_OHDR_JET_TRUNC 19
`define TQJ_OHDR_JET_SAT   20
`define TQJ_OHDR_MET_SAT   21
`define TQJ_OHDR_EVNUM     63:32
// jet beat; a null word is all zero
`define TQJ_OJET_PT        15:0
`define TQJ_OJET_ETA       27:16
`define TQJ_OJET_PHI       38:28
`define TQJ_OJET_NCONST    45:39
// missing energy beats
`define TQJ_OMET_PX        15:0
`define TQJ_OMET_PY        31:16
`define TQJ_OMET_MAG       15:0
`define TQJ_OMET_PHI       26:16
`define TQJ_OMET_SUMET     47:32
// output frame beats
`define TQJ_OBEAT_JET0     1
`define TQJ_OBEAT_PXY      13
`define TQJ_OBEAT_MAG      14

// -----------------------------------------------------------------------------
// Datapath records
// -----------------------------------------------------------------------------
// candidate in a bank
`define TQJ_CAND_W         38
`define TQJ_CAND_PT        13:0
`define TQJ_CAND_ETA       25:14
`define TQJ_CAND_PHI       36:26
`define TQJ_CAND_USE       37
// candidate lane to tq_jm_met
`define TQJ_LANE_W         26
`define TQJ_LANE_PT        13:0
`define TQJ_LANE_PHI       24:14
`define TQJ_LANE_USE       25
// jet from a cone engine
`define TQJ_JET_W          48
`define TQJ_JET_PT         15:0
`define TQJ_JET_ETA        27:16
`define TQJ_JET_PHI        38:28
`define TQJ_JET_NCONST     45:39
`define TQJ_JET_VALID      46
`define TQJ_JET_SAT        47
// missing energy results
`define TQJ_METR_W         76
`define TQJ_METR_PX        15:0
`define TQJ_METR_PY        31:16
`define TQJ_METR_MAG       47:32
`define TQJ_METR_PHI       58:48
`define TQJ_METR_SUMET     74:59
`define TQJ_METR_SAT       75
// header fields of an event, from tq_jm_ctrl to tq_jm_outsort
`define TQJ_HINFO_W        51
`define TQJ_HINFO_BX       11:0
`define TQJ_HINFO_ORBIT    12
`define TQJ_HINFO_VTX_MISS 13
`define TQJ_HINFO_IN_TRUNC 14
`define TQJ_HINFO_LINK_ERR 15
`define TQJ_HINFO_EPOCH    16
`define TQJ_HINFO_PROTO    17
`define TQJ_HINFO_ALIGN    18
`define TQJ_HINFO_EVNUM    50:19

// -----------------------------------------------------------------------------
// Configuration bank
// -----------------------------------------------------------------------------
`define TQJ_CFG_W          59
`define TQJ_CFG_SEED_THR   13:0
`define TQJ_CFG_CONE_R     20:14
`define TQJ_CFG_JET_THR    36:21
`define TQJ_CFG_ETA_MAX    48:37
`define TQJ_CFG_ORBIT_LEN  58:49

`define TQJ_DEF_SEED_THR   14'd20
`define TQJ_DEF_CONE_R     7'd92
`define TQJ_DEF_JET_THR    16'd60
`define TQJ_DEF_ETA_MAX    12'd550
`define TQJ_DEF_ORBIT_LEN  10'd594
`define TQJ_ORBIT_LEN_MIN  4
`define TQJ_CONE_R_MAX     127

// -----------------------------------------------------------------------------
// Missing energy arithmetic
// -----------------------------------------------------------------------------
`define TQJ_TRIG_W         16
`define TQJ_TRIG_ONE       32768
`define TQJ_TRIG_SHIFT     15
`define TQJ_FINE_SHIFT     11
`define TQJ_CORDIC_N       16
`define TQJ_ANGLE_FRAC     8
`define TQJ_CORDIC_GAIN    39797
`define TQJ_GAIN_SHIFT     20
`define TQJ_PHI_PERIOD     1440
`define TQJ_PHI_HALF       720
`define TQJ_PHI_QUARTER    360

// -----------------------------------------------------------------------------
// Schedule, in cycles after the input header beat
// -----------------------------------------------------------------------------
`define TQJ_FRAME          48
`define TQJ_T_ING_HDR      1
`define TQJ_T_MET_START    3
`define TQJ_T_LOAD         49
`define TQJ_T_CONE         50
`define TQJ_LOOP           7
`define TQJ_T_RANK         144
`define TQJ_LATENCY        150
`define TQJ_BX_STEP        6

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
`define TQJ_ID_VALUE       32'h54514a4d
`define TQJ_VERSION_VALUE  32'h00000100
`define TQJ_NCOUNT         9
`define TQJ_CNT_ALIGN0     0
`define TQJ_CNT_PROTO0     3
`define TQJ_CNT_JET_TRUNC  6
`define TQJ_CNT_JET_SAT    7
`define TQJ_CNT_MET_SAT    8

`endif
