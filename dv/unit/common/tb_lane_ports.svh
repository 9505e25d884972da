`ifndef TB_LANE_PORTS_SVH
`define TB_LANE_PORTS_SVH

// Ports of every lane, gathered by the testbench top for tb_unit_end
`define TB_LANE_PORTS \
    input  logic clk, \
    output logic done, \
    output int   errors

`endif
