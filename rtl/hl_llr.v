// Soft output: max-log LLRs per axis, clip and lane packing in original stream order.
`include "hl_defs.vh"

module hl_llr (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      est_valid_i,
    input  wire [     `HL_CTX_W-1:0] est_ctx_i,
    input  wire [   `HL_EST_U_W-1:0] est_u_i,
    input  wire [  `HL_EST_GL_W-1:0] est_gl_i,
    input  wire [    `HL_PERM_W-1:0] est_perm_i,
    output wire                      llr_valid_o,
    output wire [     `HL_CTX_W-1:0] llr_ctx_o,
    output wire [`HL_LLR_DATA_W-1:0] llr_data_o,
    output wire                      ev_sat_llr_o
);

  localparam LATENCY = 9;
  localparam AXIS_LATENCY = 6;
  localparam STREAMS = 4;
  localparam AXES = 2 * STREAMS;
  localparam SLOTS = 6;
  localparam NB_W = 3;
  localparam OFF_W = 6;
  localparam POS_W = `HL_U_W - `HL_U_F - 2;
  localparam CU = 2 * `HL_U_W;
  localparam MOD_FIELD_W = STREAMS * `HL_MOD_W;
  localparam CTL_W = STREAMS * (NB_W + 2 + OFF_W) + 1;

  integer s;
  integer i;

  // CONTEXT FIELDS
  wire [MOD_FIELD_W-1:0] mods = est_ctx_i[`HL_CTX_MW_LSB+`HL_MW_MOD_LSB+:MOD_FIELD_W];
  wire [`HL_CLIP_W-1:0] clip = est_ctx_i[`HL_CTX_MW_LSB+`HL_MW_CLIP_LSB+:`HL_CLIP_W];
  wire [1:0] nss_m1 = est_ctx_i[`HL_CTX_NSS_LSB+:2];
  wire err = est_ctx_i[`HL_CTX_ERR_BIT];

  // ORIGINAL ORDER AND LANE OFFSETS
  reg [`HL_MOD_W-1:0] mod;
  reg [OFF_W-1:0] len;
  reg [OFF_W-1:0] off;
  reg [POS_W-1:0] msb;
  reg [POS_W-1:0] sign_bits;
  reg [SLOTS-1:0] slots;

  reg [CU-1:0] u_reg[0:STREAMS-1];
  reg [CU-1:0] u_next[0:STREAMS-1];
  reg [`HL_GL_W-1:0] gl_reg[0:STREAMS-1];
  reg [`HL_GL_W-1:0] gl_next[0:STREAMS-1];
  reg [STREAMS*NB_W-1:0] nb_reg;
  reg [STREAMS*NB_W-1:0] nb_next;
  reg [STREAMS-1:0] bpsk_reg;
  reg [STREAMS-1:0] bpsk_next;
  reg [STREAMS-1:0] used_reg;
  reg [STREAMS-1:0] used_next;
  reg [STREAMS*OFF_W-1:0] off_reg;
  reg [STREAMS*OFF_W-1:0] off_next;
  reg [`HL_CLIP_W-1:0] clip_reg;
  reg [`HL_CLIP_W-1:0] clip_next;
  reg err_reg;
  reg err_next;

  // The slicing controls are registered per axis to keep their fanout small.
  reg [POS_W-1:0] msb_reg[0:AXES-1];
  reg [POS_W-1:0] msb_next[0:AXES-1];
  reg [POS_W-1:0] sign_bits_reg[0:AXES-1];
  reg [POS_W-1:0] sign_bits_next[0:AXES-1];
  reg [SLOTS-1:0] on_reg[0:AXES-1];
  reg [SLOTS-1:0] on_next[0:AXES-1];

  always @(*) begin
    off = {OFF_W{1'b0}};
    for (s = 0; s < STREAMS; s = s + 1) begin
      u_next[s]  = est_u_i[0+:CU];
      gl_next[s] = est_gl_i[0+:`HL_GL_W];
      for (i = 1; i < STREAMS; i = i + 1) begin
        if (est_perm_i[2*i+:2] == s[1:0]) begin
          u_next[s]  = est_u_i[i*CU+:CU];
          gl_next[s] = est_gl_i[i*`HL_GL_W+:`HL_GL_W];
        end
      end
      mod          = mods[s*`HL_MOD_W+:`HL_MOD_W];
      used_next[s] = s[1:0] <= nss_m1;
      bpsk_next[s] = mod == `HL_MOD_BPSK;
      // bits per axis, label MSB, sign bits of the slice inside, slots used
      case (mod)
        `HL_MOD_BPSK, `HL_MOD_QPSK: begin
          nb_next[s*NB_W+:NB_W] = 3'd1;
          msb                   = 6'b000001;
          sign_bits             = 6'b111111;
          slots                 = 6'b000001;
        end
        `HL_MOD_QAM16: begin
          nb_next[s*NB_W+:NB_W] = 3'd2;
          msb                   = 6'b000010;
          sign_bits             = 6'b111110;
          slots                 = 6'b000011;
        end
        `HL_MOD_QAM64: begin
          nb_next[s*NB_W+:NB_W] = 3'd3;
          msb                   = 6'b000100;
          sign_bits             = 6'b111100;
          slots                 = 6'b000111;
        end
        `HL_MOD_QAM256: begin
          nb_next[s*NB_W+:NB_W] = 3'd4;
          msb                   = 6'b001000;
          sign_bits             = 6'b111000;
          slots                 = 6'b001111;
        end
        `HL_MOD_QAM1024: begin
          nb_next[s*NB_W+:NB_W] = 3'd5;
          msb                   = 6'b010000;
          sign_bits             = 6'b110000;
          slots                 = 6'b011111;
        end
        default: begin
          nb_next[s*NB_W+:NB_W] = 3'd6;
          msb                   = 6'b100000;
          sign_bits             = 6'b100000;
          slots                 = 6'b111111;
        end
      endcase
      msb_next[2*s]   = msb;
      msb_next[2*s+1] = msb;
      sign_bits_next[2*s]   = sign_bits;
      sign_bits_next[2*s+1] = sign_bits;
      on_next[2*s]    = slots & {SLOTS{used_next[s]}};
      on_next[2*s+1]  = slots & {SLOTS{used_next[s] & ~bpsk_next[s]}};
      if (!used_next[s]) begin
        len = {OFF_W{1'b0}};
      end else if (bpsk_next[s]) begin
        len = {{(OFF_W - 1) {1'b0}}, 1'b1};
      end else begin
        len = {{(OFF_W - NB_W - 1) {1'b0}}, nb_next[s*NB_W+:NB_W], 1'b0};
      end
      off_next[s*OFF_W+:OFF_W] = off;
      off = off + len;
    end
    clip_next = clip;
    err_next  = err;
  end

  always @(posedge clk) begin
    for (s = 0; s < STREAMS; s = s + 1) begin
      u_reg[s]  <= u_next[s];
      gl_reg[s] <= gl_next[s];
    end
    for (i = 0; i < AXES; i = i + 1) begin
      msb_reg[i] <= msb_next[i];
      sign_bits_reg[i] <= sign_bits_next[i];
      on_reg[i] <= on_next[i];
    end
    nb_reg   <= nb_next;
    bpsk_reg <= bpsk_next;
    used_reg <= used_next;
    off_reg  <= off_next;
    clip_reg <= clip_next;
    err_reg  <= err_next;
  end

  // AXES
  // Axis 2s is the I part of stream s and axis 2s+1 its Q part.
  wire [AXES*SLOTS*`HL_LLR_W-1:0] llr_s7;
  wire [                AXES-1:0] sat_s7;

  genvar g;
  generate
    for (g = 0; g < AXES; g = g + 1) begin : g_axis
      hl_llr_axis #(
          .SLOTS(SLOTS),
          .POS_W(POS_W)
      ) u_axis (
          .clk   (clk),
          .u_i   (u_reg[g>>1][(g&1)*`HL_U_W+:`HL_U_W]),
          .gl_i  (gl_reg[g>>1]),
          .msb_i (msb_reg[g]),
          .sign_bits_i(sign_bits_reg[g]),
          .on_i  (on_reg[g]),
          .clip_i(clip_reg),
          .llr_o (llr_s7[g*SLOTS*`HL_LLR_W+:SLOTS*`HL_LLR_W]),
          .sat_o (sat_s7[g])
      );
    end
  endgenerate

  // CONTROL ALIGNMENT
  reg [CTL_W-1:0] ctl_reg [0:AXIS_LATENCY-1];
  reg [CTL_W-1:0] ctl_next[0:AXIS_LATENCY-1];

  always @(*) begin
    ctl_next[0] = {nb_reg, bpsk_reg, used_reg, off_reg, err_reg};
    for (i = 1; i < AXIS_LATENCY; i = i + 1) begin
      ctl_next[i] = ctl_reg[i-1];
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < AXIS_LATENCY; i = i + 1) begin
      ctl_reg[i] <= ctl_next[i];
    end
  end

  wire [ STREAMS*NB_W-1:0] nb_s7;
  wire [      STREAMS-1:0] bpsk_s7;
  wire [      STREAMS-1:0] used_s7;
  wire [STREAMS*OFF_W-1:0] off_s7;
  wire                     err_s7;

  assign {nb_s7, bpsk_s7, used_s7, off_s7, err_s7} = ctl_reg[AXIS_LATENCY-1];

  // PACKING
  hl_llr_pack #(
      .SLOTS(SLOTS),
      .NB_W (NB_W),
      .OFF_W(OFF_W)
  ) u_pack (
      .clk   (clk),
      .llr_i (llr_s7),
      .nb_i  (nb_s7),
      .bpsk_i(bpsk_s7),
      .used_i(used_s7),
      .off_i (off_s7),
      .err_i (err_s7),
      .data_o(llr_data_o)
  );

  // SATURATION EVENT
  reg sat_s8_reg;
  reg sat_s8_next;
  reg sat_s9_reg;
  reg sat_s9_next;

  always @(*) begin
    sat_s8_next = (|sat_s7) & ~err_s7;
    sat_s9_next = sat_s8_reg;
  end

  always @(posedge clk) begin
    sat_s8_reg <= sat_s8_next;
    sat_s9_reg <= sat_s9_next;
  end

  // CONTEXT
  reg [`HL_CTX_W-1:0] ctx_reg [0:LATENCY-1];
  reg [`HL_CTX_W-1:0] ctx_next[0:LATENCY-1];

  always @(*) begin
    ctx_next[0] = est_ctx_i;
    for (i = 1; i < LATENCY; i = i + 1) begin
      ctx_next[i] = ctx_reg[i-1];
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < LATENCY; i = i + 1) begin
      ctx_reg[i] <= ctx_next[i];
    end
  end

  // VALID PIPE
  reg [LATENCY-1:0] valid_reg;
  reg [LATENCY-1:0] valid_next;

  always @(*) begin
    valid_next = {valid_reg[LATENCY-2:0], est_valid_i};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  assign llr_valid_o  = valid_reg[LATENCY-1];
  assign llr_ctx_o    = ctx_reg[LATENCY-1];
  assign ev_sat_llr_o = valid_reg[LATENCY-1] & sat_s9_reg;

endmodule
