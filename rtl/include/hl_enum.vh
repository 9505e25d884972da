// Timing and shared bus of the child enumerator.
`ifndef HL_ENUM_VH
`define HL_ENUM_VH

`define HL_ENUM_LEVEL_LAT 2  // g and modulation to the shared level bus
`define HL_ENUM_LAT 12  // residual to children, four children
`define HL_ENUM_ROOT_LAT 20  // residual to children, K_MAX children

// LEVEL BUS
// g is at most rnd((2^23 - 1) A, 10) for the A of the level's modulation,
// which keeps every slicing remainder within HL_ENUM_R_W.
`define HL_ELV_W 37
`define HL_ELV_G_LSB 0  // g, Q15.14
`define HL_ELV_MASK_LSB 29  // P - 1 of the I axis
`define HL_ELV_MASK_W 6
`define HL_ELV_BPSK_BIT 35  // Q axis has the single level LQ = 0
`define HL_ELV_GZERO_BIT 36  // g is zero, every level of an axis ties

// ENUMERATOR INTERNALS
// Every distance at or above 2^21 - 96 rounds to the largest dq, so the
// operands of a distance are limited to 2^HL_ENUM_LIM_W before the sum.
`define HL_ENUM_LIM_W 21
`define HL_ENUM_GC_W 22  // g limited to 2^21
`define HL_ENUM_G3_W 23  // three times the limited g
`define HL_ENUM_R_W 32  // slicing remainder (bp << 6) - g L, signed Q.14
`define HL_ENUM_D_W 25  // distance of limited operands plus the rounding, signed Q.14
`define HL_ENUM_T_W 22  // per-axis term t, Q14.8
`define HL_ENUM_IX_W 8  // signed level index with room for -1 and P
`define HL_RK_W 5  // rank of a level within its axis list

`endif
