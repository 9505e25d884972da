// Back-end SINR and unbias factors of both linear detectors from wm and ws.
`include "hl_defs.vh"

module hl_qrd_post_snr #(
    parameter MAX_STREAMS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire start_i,  // cycle 0 of a tone
    input wire [`HL_NSHIFT_W-1:0] nshift_i,  // cycles 1 to 4
    input wire [4*`HL_W_W-1:0] wm_i,  // stream 3 from cycle 23, 2 from 24, 1 from 25, 0 from 26
    input wire [4*`HL_W_W-1:0] ws_i,
    output wire [4*`HL_SINR_W-1:0] sinr_m_o,  // all four at cycle 37
    output wire [4*`HL_UNB_W-1:0] unb_m_o,
    output wire [4*`HL_SINR_W-1:0] sinr_s_o,
    output wire [4*`HL_UNB_W-1:0] unb_s_o
);

  localparam WW = `HL_W_W;
  localparam SW = `HL_SINR_W;
  localparam UW = `HL_UNB_W;
  localparam QW = SW + 1;  // rcp(34 + 2n, w, 34) is only needed below 2^33 + 1024
  localparam WF = 24;  // fraction bits of w
  localparam XW = WF + 1;  // 2^24 - (w >> 2n)
  localparam LAST = 36;
  localparam FIRST_IN = 23;
  localparam FIRST_OUT = 33;
  localparam [XW-1:0] FULL = {1'b1, {WF{1'b0}}};
  localparam [QW-1:0] OFFSET = 1024;
  localparam [QW-1:0] SINR_LIMIT = {1'b0, {SW{1'b1}}} + OFFSET;

  // TONE TIMING
  wire [LAST:1] at;

  hl_strobe #(
      .LAST(LAST)
  ) u_strobe (
      .clk    (clk),
      .rst_n  (rst_n),
      .start_i(start_i),
      .at_o   (at)
  );

  // NOISE SHIFT HOLDS, THE LAST FOR CYCLES 23 TO 26
  reg [`HL_NSHIFT_W-1:0] nshift_hold1_reg;
  reg [`HL_NSHIFT_W-1:0] nshift_hold1_next;
  reg [`HL_NSHIFT_W-1:0] nshift_hold2_reg;
  reg [`HL_NSHIFT_W-1:0] nshift_hold2_next;
  reg [`HL_NSHIFT_W-1:0] nshift_hold3_reg;
  reg [`HL_NSHIFT_W-1:0] nshift_hold3_next;
  reg [`HL_NSHIFT_W-1:0] nshift_hold4_reg;
  reg [`HL_NSHIFT_W-1:0] nshift_hold4_next;
  reg [`HL_NSHIFT_W-1:0] nshift_hold5_reg;
  reg [`HL_NSHIFT_W-1:0] nshift_hold5_next;
  reg [`HL_NSHIFT_W-1:0] nshift_hold6_reg;
  reg [`HL_NSHIFT_W-1:0] nshift_hold6_next;

  always @(*) begin
    nshift_hold1_next = at[4] ? nshift_i : nshift_hold1_reg;
    nshift_hold2_next = at[8] ? nshift_hold1_reg : nshift_hold2_reg;
    nshift_hold3_next = at[12] ? nshift_hold2_reg : nshift_hold3_reg;
    nshift_hold4_next = at[16] ? nshift_hold3_reg : nshift_hold4_reg;
    nshift_hold5_next = at[20] ? nshift_hold4_reg : nshift_hold5_reg;
    nshift_hold6_next = at[22] ? nshift_hold5_reg : nshift_hold6_reg;
  end

  always @(posedge clk) begin
    nshift_hold1_reg <= nshift_hold1_next;
    nshift_hold2_reg <= nshift_hold2_next;
    nshift_hold3_reg <= nshift_hold3_next;
    nshift_hold4_reg <= nshift_hold4_next;
    nshift_hold5_reg <= nshift_hold5_next;
    nshift_hold6_reg <= nshift_hold6_next;
  end

  // STREAM SELECT, LAST STREAM FIRST
  reg [WW-1:0] wm_pick;
  reg [WW-1:0] ws_pick;

  always @(*) begin
    if (at[FIRST_IN]) begin
      wm_pick = wm_i[3*WW+:WW];
      ws_pick = ws_i[3*WW+:WW];
    end else if (at[FIRST_IN+1]) begin
      wm_pick = wm_i[2*WW+:WW];
      ws_pick = ws_i[2*WW+:WW];
    end else if (at[FIRST_IN+2]) begin
      wm_pick = wm_i[1*WW+:WW];
      ws_pick = ws_i[1*WW+:WW];
    end else begin
      wm_pick = wm_i[0+:WW];
      ws_pick = ws_i[0+:WW];
    end
  end

  // OPERANDS
  // rcp(34 + 2n, w, 34) is rcp(58, w << (24 - 2n), 34), and w << (24 - 2n) stays below 2^48
  // because w is at most 2^(24+2n).
  wire [WW-1:0] wm_scaled = wm_pick << (WF - 2 * nshift_hold6_reg);
  wire [WW-1:0] ws_scaled = ws_pick << (WF - 2 * nshift_hold6_reg);
  wire [WW-1:0] wm_back = wm_pick >> (2 * nshift_hold6_reg);
  wire [WW-1:0] ws_back = ws_pick >> (2 * nshift_hold6_reg);
  wire unused_back = ^{wm_back[WW-1:XW], ws_back[WW-1:XW]};

  // RECIPROCALS
  wire [QW-1:0] sinr_m_q;
  wire [QW-1:0] sinr_s_q;
  wire [UW-1:0] unb_m_q;
  wire [UW-1:0] unb_s_q;

  hl_recip #(
      .IN_W(WW),
      .P   (34 + WF),
      .W   (QW)
  ) u_sinr_m (
      .clk(clk),
      .x_i(wm_scaled),
      .q_o(sinr_m_q)
  );

  hl_recip #(
      .IN_W(WW),
      .P   (34 + WF),
      .W   (QW)
  ) u_sinr_s (
      .clk(clk),
      .x_i(ws_scaled),
      .q_o(sinr_s_q)
  );

  hl_recip #(
      .IN_W(XW),
      .P   (40),
      .W   (UW)
  ) u_unb_m (
      .clk(clk),
      .x_i(FULL - wm_back[XW-1:0]),
      .q_o(unb_m_q)
  );

  hl_recip #(
      .IN_W(XW),
      .P   (40),
      .W   (UW)
  ) u_unb_s (
      .clk(clk),
      .x_i(FULL - ws_back[XW-1:0]),
      .q_o(unb_s_q)
  );

  // SINR = min(2^33 - 1, q - 1024)
  function automatic [SW-1:0] sinr_of;
    input [QW-1:0] q;
    reg [SW-1:0] less;
    begin
      less = q[SW-1:0] - OFFSET[SW-1:0];
      if (q >= SINR_LIMIT) begin
        sinr_of = {SW{1'b1}};
      end else begin
        sinr_of = less[SW-1:0];
      end
    end
  endfunction

  // RESULTS BY STREAM
  reg [MAX_STREAMS*SW-1:0] sinr_m_reg;
  reg [MAX_STREAMS*SW-1:0] sinr_m_next;
  reg [MAX_STREAMS*SW-1:0] sinr_s_reg;
  reg [MAX_STREAMS*SW-1:0] sinr_s_next;
  reg [MAX_STREAMS*UW-1:0] unb_m_reg;
  reg [MAX_STREAMS*UW-1:0] unb_m_next;
  reg [MAX_STREAMS*UW-1:0] unb_s_reg;
  reg [MAX_STREAMS*UW-1:0] unb_s_next;
  integer stream;

  always @(*) begin
    sinr_m_next = sinr_m_reg;
    sinr_s_next = sinr_s_reg;
    unb_m_next  = unb_m_reg;
    unb_s_next  = unb_s_reg;
    for (stream = 0; stream < MAX_STREAMS; stream = stream + 1) begin
      if (at[FIRST_OUT+3-stream]) begin
        sinr_m_next[stream*SW+:SW] = sinr_of(sinr_m_q);
        sinr_s_next[stream*SW+:SW] = sinr_of(sinr_s_q);
        unb_m_next[stream*UW+:UW]  = unb_m_q;
        unb_s_next[stream*UW+:UW]  = unb_s_q;
      end
    end
  end

  always @(posedge clk) begin
    sinr_m_reg <= sinr_m_next;
    sinr_s_reg <= sinr_s_next;
    unb_m_reg  <= unb_m_next;
    unb_s_reg  <= unb_s_next;
  end

  // absent streams read as zero
  generate
    if (MAX_STREAMS < 4) begin : g_cut
      assign sinr_m_o = {{((4 - MAX_STREAMS) * SW) {1'b0}}, sinr_m_reg};
      assign unb_m_o  = {{((4 - MAX_STREAMS) * UW) {1'b0}}, unb_m_reg};
      assign sinr_s_o = {{((4 - MAX_STREAMS) * SW) {1'b0}}, sinr_s_reg};
      assign unb_s_o  = {{((4 - MAX_STREAMS) * UW) {1'b0}}, unb_s_reg};
    end else begin : g_all
      assign sinr_m_o = sinr_m_reg;
      assign unb_m_o  = unb_m_reg;
      assign sinr_s_o = sinr_s_reg;
      assign unb_s_o  = unb_s_reg;
    end
  endgenerate

endmodule
