// Timing and shared bus of the child enumerator.
`ifndef HL_ENUM_VH
`define HL_ENUM_VH

`define HL_ENUM_LEVEL_LAT 2  // g and modulation to the shared level bus
`define HL_ENUM_LAT 12  // residual to children, four children
`define HL_ENUM_ROOT_LAT 20  // residual to children, K_MAX children

// LEVEL BUS
`define HL_ELV_W 25
`define HL_ELV_G_LSB 0  // g, Q5.12
`define HL_ELV_MASK_LSB 17  // P - 1 of the I axis
`define HL_ELV_MASK_W 6
`define HL_ELV_BPSK_BIT 23  // Q axis has the single level LQ = 0
`define HL_ELV_GZERO_BIT 24  // g is zero, every level of an axis ties

// ENUMERATOR INTERNALS
`define HL_ENUM_R_W 26  // slicing remainder, signed Q.12
`define HL_ENUM_D_W 27  // signed distance to a level, Q.12
`define HL_ENUM_T_W 23  // per-axis term, at most 2^22
`define HL_ENUM_IX_W 8  // signed level index with room for -1 and P
`define HL_RK_W 5  // rank of a level within its axis list

`endif
