// Shared widths, field positions and encodings of halite-mimo.
`ifndef HL_DEFS_VH
`define HL_DEFS_VH

// SAMPLES AND BEATS
`define HL_SAMPLE_W 16
`define HL_LANES 4
`define HL_AXIS_DATA_W 128
`define HL_TONE_W 11
`define HL_SET_ID_W 4

// S_CSI_TUSER
`define HL_CSI_TUSER_W 36
`define HL_CSI_TONE_LSB 0
`define HL_CSI_NVAR_LSB 11
`define HL_CSI_NVAR_W 16
`define HL_CSI_NSS_LSB 27
`define HL_CSI_NRX_LSB 29
`define HL_CSI_SET_LSB 31
`define HL_CSI_DISCARD_BIT 35

// NOISE VARIANCE FLOAT
`define HL_NVAR_MANT_W 12
`define HL_NVAR_EXP_W 4

// S_RX_TUSER
`define HL_RX_TUSER_W 17
`define HL_RX_TONE_LSB 0
`define HL_RX_SOP_BIT 11
`define HL_RX_SWAP_BIT 12
`define HL_RX_SET_LSB 13

// M_LLR
`define HL_LLR_W 8
`define HL_LLR_LANES 48
`define HL_LLR_DATA_W 384
`define HL_LLR_TUSER_W 13
`define HL_OUT_TONE_LSB 0
`define HL_OUT_SOP_BIT 11
`define HL_OUT_ERR_BIT 12

// APB
`define HL_APB_ADDR_W 12
`define HL_APB_DATA_W 32

// LATENCY AND ADMISSION
`define HL_LAT_LIN 44
`define HL_LAT_TREE 127
`define HL_GAP_TREE_LIN 85
`define HL_CREDITS 64
`define HL_LIMIT_LIN 32
`define HL_LIMIT_TREE 64
`define HL_CNT_W 7
`define HL_SWAP_WAIT_W 16  // SWAP_WAIT field and wait counter

// DETECTORS
`define HL_DET_W 2
`define HL_DET_MMSE 2'd0
`define HL_DET_SIC 2'd1
`define HL_DET_KBEST 2'd2

// MODULATIONS
`define HL_MOD_W 3
`define HL_MOD_BPSK 3'd0
`define HL_MOD_QPSK 3'd1
`define HL_MOD_QAM16 3'd2
`define HL_MOD_QAM64 3'd3
`define HL_MOD_QAM256 3'd4
`define HL_MOD_QAM1024 3'd5
`define HL_MOD_QAM4096 3'd6

// LLR CONTROL
`define HL_SCALE_W 8
`define HL_CLIP_W 7

// BANK STATES
`define HL_BANK_ST_W 3
`define HL_BANK_FREE 3'd0
`define HL_BANK_WRITING 3'd1
`define HL_BANK_READY 3'd2
`define HL_BANK_READING 3'd3
`define HL_BANK_DRAINING 3'd4
`define HL_GEO_W 2  // nss or nrx minus 1 of a bank
`define HL_BANKS 2

// NORMALIZED CHANNEL AND NOISE
`define HL_EXP_W 4
`define HL_SIGMA_W 17
`define HL_SIGMA_MAX 17'h1FFFF
`define HL_NSHIFT_W 4  // noise shift n of a tone
`define HL_NSHIFT_MAX 4'd12  // cap of the noise shift

// QR INTERNAL ARITHMETIC
`define HL_QR_W 26
`define HL_QR_F 22
`define HL_QR_ITER 18
`define HL_QR_GAIN_W 24
`define HL_QR_GAIN_C 24'd10188014
`define HL_QR_GAIN_SHIFT 24
`define HL_NORM_W 36

// RECORD FIELD WIDTHS
`define HL_QH_W 18
`define HL_R_W 20  // rd, Q4.16, not stored
`define HL_RDIAG_W 23  // rdiag in noise units, Q15.8
`define HL_RTIL_W 27
`define HL_ROFF_W 24  // roff in noise units, Q16.8
`define HL_RINV_W 28
`define HL_SINR_W 33
`define HL_UNB_W 24
`define HL_NINV_W 17  // 1 / (sigma 2^n)^2, Q1.16
`define HL_S_W 30  // scaled S = sn R^-1, Q14.16
`define HL_W_W 49  // scaled error variance, Q.24 up to 2^48
`define HL_PERM_W 8
`define HL_RANK_THRESHOLD 20'd16

// Q GROUP: qh[i][r] at ((i*4 + r) * 36), real part low; exponent on top
`define HL_QGRP_QH_LSB 0
`define HL_QGRP_EXP_LSB 576
`define HL_QGRP_NSHIFT_LSB 580
`define HL_QGRP_W 584

// R GROUP
`define HL_RGRP_RDIAG_LSB 0
`define HL_RGRP_RTIL_LSB 92
`define HL_RGRP_RINV_LSB 416
`define HL_RGRP_SINRM_LSB 528
`define HL_RGRP_UNBM_LSB 660
`define HL_RGRP_SINRS_LSB 756
`define HL_RGRP_UNBS_LSB 888
`define HL_RGRP_NINV_LSB 984
`define HL_RGRP_SIGMA_LSB 1001
`define HL_RGRP_PERM_LSB 1018
`define HL_RGRP_RANK_LSB 1026
`define HL_RGRP_CLAMP_BIT 1030
`define HL_RGRP_ROFF_LSB 1031
`define HL_RGRP_W 1319

// VECTOR PIPE ARITHMETIC
`define HL_Y_W 20  // yr of the linear class, Q4.16
`define HL_YN_W 24  // yr of the tree class, Q16.8
`define HL_X_W 20
`define HL_SICP_W 27
`define HL_GU_W 26
`define HL_U_W 18
`define HL_U_F 10
`define HL_GL_W 32
`define HL_A_W 17
`define HL_INVA_W 17
`define HL_A2_W 25
`define HL_A2M_W 20  // A2 mantissa, A2 = a2m * 2 << a2e
`define HL_A2E_W 3
`define HL_HALF_W 6  // half the PAM size of one axis

// REGISTER MAP
`define HL_REG_ID 12'h000
`define HL_REG_CONFIG 12'h004
`define HL_REG_CTRL 12'h010
`define HL_REG_MODE 12'h014
`define HL_REG_MODULATION 12'h018
`define HL_REG_LLR 12'h01C
`define HL_REG_ACT_MODE 12'h020
`define HL_REG_ACT_MODUL 12'h024
`define HL_REG_ACT_LLR 12'h028
`define HL_REG_STATUS 12'h030
`define HL_REG_IRQ_ENABLE 12'h034
`define HL_REG_BANK 12'h038
`define HL_REG_SWAP_WAIT 12'h03C
`define HL_REG_CNT_SAT_IN 12'h040
`define HL_REG_CNT_SAT_ROT 12'h044
`define HL_REG_CNT_SAT_LLR 12'h048
`define HL_REG_CNT_CLAMP 12'h04C
`define HL_REG_CNT_RANK 12'h050
`define HL_REG_CNT_ERR_VEC 12'h054

`define HL_ID_VALUE 32'h484C_4D01

// STATUS BITS
`define HL_STATUS_W 12
`define HL_ST_CSI_RANGE 0
`define HL_ST_CSI_TONE 1
`define HL_ST_CSI_FRAME 2
`define HL_ST_CSI_NRX 3
`define HL_ST_RX_ERR_VEC 4
`define HL_ST_SET_DISCARD 5
`define HL_ST_RX_FLAG 6
`define HL_ST_SAT 7
`define HL_ST_SIGMA_CLAMP 8
`define HL_ST_RANK 9
`define HL_ST_SWAP_GIVEUP 10
`define HL_ST_CSI_GEOM 11

// RESET VALUES
`define HL_MODE_RESET 32'h0000_0000
`define HL_MODUL_RESET 32'h0000_0249
`define HL_LLR_RESET 32'h0000_7F10

// MODE WORD (one packet's detector, modulations and LLR control)
`define HL_MW_W 32
`define HL_MW_DET_LSB 0
`define HL_MW_KSEL_LSB 2
`define HL_MW_PRESEL_BIT 4
`define HL_MW_MOD_LSB 5
`define HL_MW_SCALE_LSB 17
`define HL_MW_CLIP_LSB 25

// VECTOR CONTEXT (travels with every admitted vector)
`define HL_CTX_W 61
`define HL_CTX_TONE_LSB 0
`define HL_CTX_SOP_BIT 11
`define HL_CTX_TLAST_BIT 12
`define HL_CTX_ERR_BIT 13
`define HL_CTX_BANK_BIT 14
`define HL_CTX_TAGGED_BIT 15
`define HL_CTX_MW_LSB 16
`define HL_CTX_NSS_LSB 48
`define HL_CTX_NRX_LSB 50
`define HL_CTX_SEQ_LSB 52
`define HL_SEQ_W 8
`define HL_CTX_SATR_BIT 60

// CHANNEL TONE BUNDLE (hl_csi to hl_qrd)
`define HL_HMAT_W 512

// QR CORE TO BACK END: entry (i, j) at (4i + j) * 52, real part low
`define HL_QR_MAT_W 832

// RECEIVE PIPE BUNDLES
`define HL_YR_W 192  // 4 x 2 fields of HL_YN_W; a linear vector sign-extends its yr
`define HL_EST_U_W 144
`define HL_EST_GL_W 128  // 4 x HL_GL_W

// RECEIVE PIPE TIMING
// Cycles after the s_rx handshake: hl_rot hands the vector on, hl_lin gives its
// estimates, and both classes write hl_out in the cycle before their beat is due.
`define HL_T_VEC 9
`define HL_T_EST 27
`define HL_T_WR_LIN 43
`define HL_T_LIST 112
`define HL_T_WR_TREE 126

// TREE SEARCH
`define HL_KSEL_W 2
`define HL_CHILDREN 4
`define HL_LVL_W 6  // level index m of one axis
`define HL_SYM_W 12  // point of one stream: m of I low, m of Q high
`define HL_PATH_W 48  // points of the four sorted streams
`define HL_GZERO_W 4  // zero spacing flag of each sorted stream
`define HL_MET_W 22  // accumulated metric, Q14.8, limited to 2^22 - 1
`define HL_PART_W 23  // partial metric, Q15.8
`define HL_B_W 24  // residual, Q16.8
`define HL_AT_W 25  // constellation constant of the tree search, Q1.24
`define HL_G_W 29  // half point spacing, Q15.14
`define HL_PJ_W 30  // off-diagonal constant pj, Q16.14
`define HL_DQ_W 15  // rounded and limited distance, Q7.8
`define HL_GT_W 20  // LLR gain, Q4.16
`define HL_CM_W 23  // corrected metric, signed Q15.8

`endif
