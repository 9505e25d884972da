`include "hl_defs.vh"

interface hl_csi_if (input logic clk);
  logic                         tvalid;
  logic                         tready;
  logic [`HL_AXIS_DATA_W-1:0]   tdata;
  logic [`HL_CSI_TUSER_W-1:0]   tuser;
  logic                         tlast;
endinterface

interface hl_rx_if (input logic clk);
  logic                         tvalid;
  logic                         tready;
  logic [`HL_AXIS_DATA_W-1:0]   tdata;
  logic [`HL_RX_TUSER_W-1:0]    tuser;
  logic                         tlast;
endinterface

interface hl_llr_if (input logic clk);
  logic                         tvalid;
  logic                         tready;
  logic [`HL_LLR_DATA_W-1:0]    tdata;
  logic [`HL_LLR_TUSER_W-1:0]   tuser;
  logic                         tlast;
endinterface

interface hl_apb_if (input logic clk);
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic [`HL_APB_ADDR_W-1:0]    paddr;
  logic [`HL_APB_DATA_W-1:0]    pwdata;
  logic [3:0]                   pstrb;
  logic [2:0]                   pprot;
  logic [`HL_APB_DATA_W-1:0]    prdata;
  logic                         pready;
  logic                         pslverr;
endinterface

interface hl_sys_if (input logic clk);
  logic                         rst_n;
  logic                         irq;
  logic [2*`HL_BANK_ST_W-1:0]   bank_state;  // probed from hl_mimo
  logic [2*`HL_SET_ID_W-1:0]    bank_set;
endinterface
