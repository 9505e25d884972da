// Timing and shared bus width of the child enumerator.
`ifndef HL_ENUM_VH
`define HL_ENUM_VH

`define HL_ENUM_LEVEL_LAT  2     // g and modulation to the shared level bus
`define HL_ENUM_LAT        12    // residual to children, four children
`define HL_ENUM_ROOT_LAT   20    // residual to children, K_MAX children
`define HL_ELV_W           64    // shared level bus

`endif
