// QR back end: turns the working R, Q^H and sigma of a tone into its channel record.
`include "hl_defs.vh"
`include "hl_sat.vh"

module hl_qrd_post #(
    parameter MAX_STREAMS = 4,
    parameter MAX_RX = 4
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    in_valid_i,
    input  wire                    in_real_i,
    input  wire                    in_last_i,
    input  wire [  `HL_TONE_W-1:0] in_tone_i,
    input  wire                    in_bank_i,
    input  wire [`HL_QR_MAT_W-1:0] in_r_i,
    input  wire [`HL_QR_MAT_W-1:0] in_b_i,
    input  wire [  `HL_PERM_W-1:0] in_perm_i,
    input  wire [ `HL_SIGMA_W-1:0] in_sigma_i,
    input  wire [`HL_NSHIFT_W-1:0] in_nshift_i,
    input  wire [ `HL_SIGMA_W-1:0] in_sn_i,
    input  wire [   `HL_EXP_W-1:0] in_exp_i,
    input  wire                    in_clamp_i,
    input  wire [             1:0] in_nss_m1_i,
    output wire                    out_valid_o,
    output wire                    out_real_o,
    output wire                    out_last_o,
    output wire [  `HL_TONE_W-1:0] out_tone_o,
    output wire                    out_bank_o,
    output wire [  `HL_QGRP_W-1:0] out_qgrp_o,
    output wire [  `HL_RGRP_W-1:0] out_rgrp_o,
    output wire                    out_rank_o    // a rank flag among the present streams
);

  localparam QRW = `HL_QR_W;
  localparam EW = 2 * QRW;  // complex working entry
  localparam RW = `HL_R_W;
  localparam GW = `HL_RDIAG_W;
  localparam NW = `HL_NSHIFT_W;
  localparam QHW = `HL_QH_W;
  localparam VW = `HL_RINV_W;
  localparam LATENCY = 37;
  localparam INV_AT = 15;
  localparam TIL_AT = 17;
  localparam OW = `HL_ROFF_W;
  localparam CT = 2 * `HL_RTIL_W;  // complex rtil
  localparam PW = 2 * RW;  // complex rounded R
  localparam DW = RW - 1;  // pivot bits, below the unsigned limit
  localparam FLOP_BITS = 4096;  // largest tone buffer kept in flops

  // FIELDS KEPT
  // Only the streams below MAX_STREAMS and the lanes below MAX_RX are computed and buffered.
  localparam PAIRS = MAX_STREAMS * (MAX_STREAMS - 1) / 2;
  localparam QH_BITS = MAX_STREAMS * MAX_RX * 2 * QHW;
  localparam OFF_BITS = PAIRS * 2 * OW;
  localparam RR_BITS = PAIRS * PW;
  localparam TIL_BITS = PAIRS * CT;
  localparam INV_BITS = MAX_STREAMS * VW + `HL_NINV_W;

  // SIDE WORD FIELDS
  localparam SD_RDIAG = 0;
  localparam SD_RANK = SD_RDIAG + MAX_STREAMS * GW;
  localparam SD_SIGMA = SD_RANK + MAX_STREAMS;
  localparam SD_NSHIFT = SD_SIGMA + `HL_SIGMA_W;
  localparam SD_PERM = SD_NSHIFT + NW;
  localparam SD_EXP = SD_PERM + `HL_PERM_W;
  localparam SD_CLAMP = SD_EXP + `HL_EXP_W;
  localparam SD_TONE = SD_CLAMP + 1;
  localparam SD_BANK = SD_TONE + `HL_TONE_W;
  localparam SD_LAST = SD_BANK + 1;
  localparam SD_REAL = SD_LAST + 1;
  localparam SD_NSS = SD_REAL + 1;
  localparam SIDE_BITS = SD_NSS + 2;

  // ROUNDING HELPERS
  // rnd(v, 6) = (v >> 6) + v[5], taking the working value from bit 5 up
  function automatic [QRW-6:0] round6;
    input [QRW-1:5] value;
    begin
      round6 = {value[QRW-1], value[QRW-1:6]} + {{(QRW - 6) {1'b0}}, value[5]};
    end
  endfunction

  // rnd(v << n, 14) = (v << n >> 14) + bit 13 of v << n, from v >>> (13 - n)
  function automatic [QRW-1:0] round_noise;
    input [QRW-1:0] value;
    input [NW-1:0] nshift;
    reg [QRW-1:0] part;
    begin
      part = $signed(value) >>> (13 - nshift);
      round_noise = {part[QRW-1], part[QRW-1:1]} + {{(QRW - 1) {1'b0}}, part[0]};
    end
  endfunction

  // usat(v, 23)
  function automatic [GW-1:0] usat_diag;
    input [QRW-1:0] value;
    begin
      if (value[QRW-1]) begin
        usat_diag = {GW{1'b0}};
      end else if (value[QRW-2:GW] != {(QRW - 1 - GW) {1'b0}}) begin
        usat_diag = {GW{1'b1}};
      end else begin
        usat_diag = value[GW-1:0];
      end
    end
  endfunction

  `HL_SAT_SIGNED(sat_qh, QRW - 5, QHW)
  `HL_SAT_SIGNED(sat_r, QRW - 5, RW)
  `HL_SAT_SIGNED(sat_off, QRW, OW)

  // usat(v, 19) in a 20-bit field
  `HL_SAT_UNSIGNED(usat_rd, QRW - 5, RW)

  // TONE TIMING
  wire [LATENCY:1] at;

  hl_strobe #(
      .LAST(LATENCY)
  ) u_strobe (
      .clk    (clk),
      .rst_n  (rst_n),
      .start_i(in_valid_i),
      .at_o   (at)
  );

  // INPUT ROUNDING
  // rd is the Q4.16 pivot of rinv, rank and rtil, while rdiag and roff go to the record in
  // noise units.
  reg [QH_BITS-1:0] qh;
  reg [MAX_STREAMS*RW-1:0] rd;
  reg [MAX_STREAMS*GW-1:0] rdiag;
  reg [MAX_STREAMS-1:0] rank;
  reg [RR_BITS-1:0] rr;
  reg [OFF_BITS-1:0] roff;
  integer i;
  integer j;
  integer kept;

  always @(*) begin
    for (i = 0; i < MAX_STREAMS; i = i + 1) begin
      for (j = 0; j < MAX_RX; j = j + 1) begin
        qh[(i*MAX_RX+j)*2*QHW+:QHW]     = sat_qh(round6(in_b_i[(4*i+j)*EW+5+:QRW-5]));
        qh[(i*MAX_RX+j)*2*QHW+QHW+:QHW] = sat_qh(round6(in_b_i[(4*i+j)*EW+QRW+5+:QRW-5]));
      end
      rd[i*RW+:RW]    = usat_rd(round6(in_r_i[(5*i)*EW+5+:QRW-5]));
      rank[i]         = (rd[i*RW+:RW] <= `HL_RANK_THRESHOLD);
      rdiag[i*GW+:GW] = usat_diag(round_noise(in_r_i[(5*i)*EW+:QRW], in_nshift_i));
    end
    kept = 0;
    for (i = 0; i < MAX_STREAMS - 1; i = i + 1) begin
      for (j = i + 1; j < MAX_STREAMS; j = j + 1) begin
        rr[kept*PW+:RW]        = sat_r(round6(in_r_i[(4*i+j)*EW+5+:QRW-5]));
        rr[kept*PW+RW+:RW]     = sat_r(round6(in_r_i[(4*i+j)*EW+QRW+5+:QRW-5]));
        roff[kept*2*OW+:OW]    = sat_off(round_noise(in_r_i[(4*i+j)*EW+:QRW], in_nshift_i));
        roff[kept*2*OW+OW+:OW] = sat_off(round_noise(in_r_i[(4*i+j)*EW+QRW+:QRW], in_nshift_i));
        kept                   = kept + 1;
      end
    end
  end

  // OPERANDS FOR CYCLES 1 TO 4
  reg [MAX_STREAMS*DW-1:0] rdiag_reg;
  reg [MAX_STREAMS*DW-1:0] rdiag_next;
  reg [RR_BITS-1:0] rr_reg;
  reg [RR_BITS-1:0] rr_next;
  reg [`HL_SIGMA_W-1:0] sn_reg;
  reg [`HL_SIGMA_W-1:0] sn_next;
  reg [NW-1:0] nshift_reg;
  reg [NW-1:0] nshift_next;
  reg [1:0] nss_reg;
  reg [1:0] nss_next;

  always @(*) begin
    rdiag_next  = rdiag_reg;
    rr_next     = rr_reg;
    sn_next     = sn_reg;
    nshift_next = nshift_reg;
    nss_next    = nss_reg;
    if (in_valid_i) begin
      for (i = 0; i < MAX_STREAMS; i = i + 1) begin
        rdiag_next[i*DW+:DW] = rd[i*RW+:DW];
      end
      rr_next     = rr;
      sn_next     = in_sn_i;
      nshift_next = in_nshift_i;
      nss_next    = in_nss_m1_i;
    end
  end

  always @(posedge clk) begin
    rdiag_reg  <= rdiag_next;
    rr_reg     <= rr_next;
    sn_reg     <= sn_next;
    nshift_reg <= nshift_next;
    nss_reg    <= nss_next;
  end

  // full layouts for the arithmetic, absent entries zero
  reg [4*DW-1:0] rdiag_full;
  reg [6*PW-1:0] rr_full;

  integer full_pair;
  integer full_kept;

  always @(*) begin
    rdiag_full = {4 * DW{1'b0}};
    rr_full    = {6 * PW{1'b0}};
    for (i = 0; i < MAX_STREAMS; i = i + 1) begin
      rdiag_full[i*DW+:DW] = rdiag_reg[i*DW+:DW];
    end
    full_pair = 0;
    full_kept = 0;
    for (i = 0; i < 3; i = i + 1) begin
      for (j = i + 1; j < 4; j = j + 1) begin
        if (j < MAX_STREAMS) begin
          rr_full[full_pair*PW+:PW] = rr_reg[full_kept*PW+:PW];
          full_kept = full_kept + 1;
        end
        full_pair = full_pair + 1;
      end
    end
  end

  // sn takes the place of sigma in the record.
  wire unused_sigma = ^in_sigma_i;

  // ARITHMETIC
  wire [4*VW-1:0] rinv;
  wire [`HL_NINV_W-1:0] ninv;
  wire [6*CT-1:0] rtil;
  wire [CT-1:0] rtil01;
  wire [CT-1:0] rtil02;
  wire [CT-1:0] rtil03;
  wire [CT-1:0] rtil12;
  wire [CT-1:0] rtil13;
  wire [CT-1:0] rtil23;
  wire [`HL_S_W-1:0] s00;
  wire [`HL_S_W-1:0] s11;
  wire [`HL_S_W-1:0] s22;
  wire [`HL_S_W-1:0] s33;
  wire [4*`HL_W_W-1:0] wm;
  wire [4*`HL_W_W-1:0] ws;
  wire [4*`HL_SINR_W-1:0] sinr_m;
  wire [4*`HL_UNB_W-1:0] unb_m;
  wire [4*`HL_SINR_W-1:0] sinr_s;
  wire [4*`HL_UNB_W-1:0] unb_s;

  hl_qrd_post_solve #(
      .MAX_STREAMS(MAX_STREAMS)
  ) u_solve (
      .clk     (clk),
      .rst_n   (rst_n),
      .start_i (in_valid_i),
      .rdiag_i (rdiag_full),
      .rr_i    (rr_full),
      .sn_i    (sn_reg),
      .rinv_o  (rinv),
      .ninv_o  (ninv),
      .rtil_o  (rtil),
      .rtil01_o(rtil01),
      .rtil02_o(rtil02),
      .rtil03_o(rtil03),
      .rtil12_o(rtil12),
      .rtil13_o(rtil13),
      .rtil23_o(rtil23),
      .s00_o   (s00),
      .s11_o   (s11),
      .s22_o   (s22),
      .s33_o   (s33)
  );

  hl_qrd_post_smat #(
      .MAX_STREAMS(MAX_STREAMS)
  ) u_smat (
      .clk     (clk),
      .rst_n   (rst_n),
      .start_i (in_valid_i),
      .nss_m1_i(nss_reg),
      .nshift_i(nshift_reg),
      .rtil01_i(rtil01),
      .rtil02_i(rtil02),
      .rtil03_i(rtil03),
      .rtil12_i(rtil12),
      .rtil13_i(rtil13),
      .rtil23_i(rtil23),
      .s00_i   (s00),
      .s11_i   (s11),
      .s22_i   (s22),
      .s33_i   (s33),
      .wm_o    (wm),
      .ws_o    (ws)
  );

  hl_qrd_post_snr #(
      .MAX_STREAMS(MAX_STREAMS)
  ) u_snr (
      .clk     (clk),
      .rst_n   (rst_n),
      .start_i (in_valid_i),
      .nshift_i(nshift_reg),
      .wm_i    (wm),
      .ws_i    (ws),
      .sinr_m_o(sinr_m),
      .unb_m_o (unb_m),
      .sinr_s_o(sinr_s),
      .unb_s_o (unb_s)
  );

  // TONE BUFFERS
  // Every buffer is written once per tone in tone order and read at cycle 36, so each write
  // keeps its own pointer and one pointer serves the reads.
  reg [3:0] side_wr_reg;
  reg [3:0] side_wr_next;
  reg [3:0] rd_reg;
  reg [3:0] rd_next;
  reg [2:0] inv_wr_reg;
  reg [2:0] inv_wr_next;
  reg [2:0] til_wr_reg;
  reg [2:0] til_wr_next;

  always @(*) begin
    side_wr_next = side_wr_reg + {3'd0, in_valid_i};
    rd_next      = rd_reg + {3'd0, at[LATENCY-1]};
    inv_wr_next  = inv_wr_reg + {2'd0, at[INV_AT]};
    til_wr_next  = til_wr_reg + {2'd0, at[TIL_AT]};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      side_wr_reg <= 4'd0;
      rd_reg      <= 4'd0;
      inv_wr_reg  <= 3'd0;
      til_wr_reg  <= 3'd0;
    end else begin
      side_wr_reg <= side_wr_next;
      rd_reg      <= rd_next;
      inv_wr_reg  <= inv_wr_next;
      til_wr_reg  <= til_wr_next;
    end
  end

  // WRITE STAGE
  // The rounded qh and roff are registered before the register file, so no macro pin is
  // driven from a port through logic. The write lands in cycle 1 of the tone and its read
  // is in cycle 36, so the stage needs no bypass.
  reg qh_wr_valid_reg;
  reg qh_wr_valid_next;
  reg [3:0] qh_wr_addr_reg;
  reg [3:0] qh_wr_addr_next;
  reg [QH_BITS+OFF_BITS-1:0] qh_wr_word_reg;
  reg [QH_BITS+OFF_BITS-1:0] qh_wr_word_next;

  always @(*) begin
    qh_wr_valid_next = in_valid_i;
    qh_wr_addr_next  = qh_wr_addr_reg;
    qh_wr_word_next  = qh_wr_word_reg;
    if (in_valid_i) begin
      qh_wr_addr_next = side_wr_reg;
      qh_wr_word_next = {roff, qh};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      qh_wr_valid_reg <= 1'b0;
    end else begin
      qh_wr_valid_reg <= qh_wr_valid_next;
    end
  end

  always @(posedge clk) begin
    qh_wr_addr_reg <= qh_wr_addr_next;
    qh_wr_word_reg <= qh_wr_word_next;
  end

  // roff waits for the record in the register file of qh rather than in flops.
  wire [ QH_BITS-1:0] qh_read;
  wire [OFF_BITS-1:0] roff_read;

  hl_ram_1r1w #(
      .WIDTH(QH_BITS + OFF_BITS),
      .DEPTH(16)
  ) u_qh_ram (
      .clk    (clk),
      .we_i   (qh_wr_valid_reg),
      .waddr_i(qh_wr_addr_reg),
      .wdata_i(qh_wr_word_reg),
      .re_i   (at[LATENCY-1]),
      .raddr_i(rd_reg),
      .rdata_o({roff_read, qh_read})
  );

  // The side word, the reciprocals and rtil are small enough for flops.
  wire [SIDE_BITS-1:0] side_word;
  wire [SIDE_BITS-1:0] side_read;
  wire [INV_BITS-1:0] inv_read;
  wire [TIL_BITS-1:0] til_read;
  reg [TIL_BITS-1:0] til_kept;
  integer til_pair;
  integer til_index;

  assign side_word = {
    in_nss_m1_i,
    in_real_i,
    in_last_i,
    in_bank_i,
    in_tone_i,
    in_clamp_i,
    in_exp_i,
    in_perm_i,
    in_nshift_i,
    in_sn_i,
    rank,
    rdiag
  };

  always @(*) begin
    til_kept  = {TIL_BITS{1'b0}};
    til_pair  = 0;
    til_index = 0;
    for (i = 0; i < 3; i = i + 1) begin
      for (j = i + 1; j < 4; j = j + 1) begin
        if (j < MAX_STREAMS) begin
          til_kept[til_index*CT+:CT] = rtil[til_pair*CT+:CT];
          til_index = til_index + 1;
        end
        til_pair = til_pair + 1;
      end
    end
  end

  hl_ram_1r1w #(
      .WIDTH    (SIDE_BITS),
      .DEPTH    (16),
      .FLOP_BITS(FLOP_BITS)
  ) u_side_ram (
      .clk    (clk),
      .we_i   (in_valid_i),
      .waddr_i(side_wr_reg),
      .wdata_i(side_word),
      .re_i   (at[LATENCY-1]),
      .raddr_i(rd_reg),
      .rdata_o(side_read)
  );

  hl_ram_1r1w #(
      .WIDTH    (INV_BITS),
      .DEPTH    (8),
      .FLOP_BITS(FLOP_BITS)
  ) u_inv_ram (
      .clk    (clk),
      .we_i   (at[INV_AT]),
      .waddr_i(inv_wr_reg),
      .wdata_i({ninv, rinv[0+:MAX_STREAMS*VW]}),
      .re_i   (at[LATENCY-1]),
      .raddr_i(rd_reg[2:0]),
      .rdata_o(inv_read)
  );

  hl_ram_1r1w #(
      .WIDTH    (TIL_BITS),
      .DEPTH    (8),
      .FLOP_BITS(FLOP_BITS)
  ) u_til_ram (
      .clk    (clk),
      .we_i   (at[TIL_AT]),
      .waddr_i(til_wr_reg),
      .wdata_i(til_kept),
      .re_i   (at[LATENCY-1]),
      .raddr_i(rd_reg[2:0]),
      .rdata_o(til_read)
  );

  // RECORD
  wire [1:0] nss_read = side_read[SD_NSS+:2];
  wire [MAX_STREAMS-1:0] rank_read = side_read[SD_RANK+:MAX_STREAMS];
  reg [3:0] present;

  always @(*) begin
    case (nss_read)
      2'd0: present = 4'b0001;
      2'd1: present = 4'b0011;
      2'd2: present = 4'b0111;
      default: present = 4'b1111;
    endcase
  end

  assign out_valid_o = at[LATENCY];
  assign out_real_o  = side_read[SD_REAL];
  assign out_last_o  = side_read[SD_LAST];
  assign out_tone_o  = side_read[SD_TONE+:`HL_TONE_W];
  assign out_bank_o  = side_read[SD_BANK];
  assign out_rank_o  = |(rank_read & present[MAX_STREAMS-1:0]);

  generate
    if (MAX_STREAMS < 4) begin : g_cut
      wire unused_streams = ^{rinv[4*VW-1:MAX_STREAMS*VW], present[3:MAX_STREAMS]};
    end
  endgenerate

  reg [`HL_QGRP_W-1:0] qgrp;
  reg [`HL_RGRP_W-1:0] rgrp;

  // Fields of absent streams, pairs and lanes stay zero.
  integer record_pair;
  integer record_index;

  always @(*) begin
    qgrp = {`HL_QGRP_W{1'b0}};
    rgrp = {`HL_RGRP_W{1'b0}};
    for (i = 0; i < MAX_STREAMS; i = i + 1) begin
      for (j = 0; j < MAX_RX; j = j + 1) begin
        qgrp[`HL_QGRP_QH_LSB+(4*i+j)*2*QHW+:2*QHW] = qh_read[(i*MAX_RX+j)*2*QHW+:2*QHW];
      end
      rgrp[`HL_RGRP_RDIAG_LSB+i*GW+:GW]                 = side_read[SD_RDIAG+i*GW+:GW];
      rgrp[`HL_RGRP_RINV_LSB+i*VW+:VW]                  = inv_read[i*VW+:VW];
      rgrp[`HL_RGRP_SINRM_LSB+i*`HL_SINR_W+:`HL_SINR_W] = sinr_m[i*`HL_SINR_W+:`HL_SINR_W];
      rgrp[`HL_RGRP_UNBM_LSB+i*`HL_UNB_W+:`HL_UNB_W]    = unb_m[i*`HL_UNB_W+:`HL_UNB_W];
      rgrp[`HL_RGRP_SINRS_LSB+i*`HL_SINR_W+:`HL_SINR_W] = sinr_s[i*`HL_SINR_W+:`HL_SINR_W];
      rgrp[`HL_RGRP_UNBS_LSB+i*`HL_UNB_W+:`HL_UNB_W]    = unb_s[i*`HL_UNB_W+:`HL_UNB_W];
      rgrp[`HL_RGRP_PERM_LSB+2*i+:2]                    = side_read[SD_PERM+2*i+:2];
      rgrp[`HL_RGRP_RANK_LSB+i]                         = rank_read[i];
    end
    record_pair  = 0;
    record_index = 0;
    for (i = 0; i < 3; i = i + 1) begin
      for (j = i + 1; j < 4; j = j + 1) begin
        if (j < MAX_STREAMS) begin
          rgrp[`HL_RGRP_RTIL_LSB+record_pair*CT+:CT]     = til_read[record_index*CT+:CT];
          rgrp[`HL_RGRP_ROFF_LSB+record_pair*2*OW+:2*OW] = roff_read[record_index*2*OW+:2*OW];
          record_index                                   = record_index + 1;
        end
        record_pair = record_pair + 1;
      end
    end
    qgrp[`HL_QGRP_EXP_LSB+:`HL_EXP_W]     = side_read[SD_EXP+:`HL_EXP_W];
    qgrp[`HL_QGRP_NSHIFT_LSB+:NW]         = side_read[SD_NSHIFT+:NW];
    rgrp[`HL_RGRP_NINV_LSB+:`HL_NINV_W]   = inv_read[MAX_STREAMS*VW+:`HL_NINV_W];
    rgrp[`HL_RGRP_SIGMA_LSB+:`HL_SIGMA_W] = side_read[SD_SIGMA+:`HL_SIGMA_W];
    rgrp[`HL_RGRP_CLAMP_BIT]              = side_read[SD_CLAMP];
  end

  assign out_qgrp_o = qgrp;
  assign out_rgrp_o = rgrp;

endmodule
