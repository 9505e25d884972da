// Soft output of both detector classes: linear max-log LLRs, list LLRs and lane packing.
`include "hl_defs.vh"

module hl_llr #(
    parameter K_MAX = 16,
    parameter MAX_STREAMS = 4
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        est_valid_i,
    input  wire [       `HL_CTX_W-1:0] est_ctx_i,
    input  wire [     `HL_EST_U_W-1:0] est_u_i,
    input  wire [    `HL_EST_GL_W-1:0] est_gl_i,
    input  wire [      `HL_PERM_W-1:0] est_perm_i,
    input  wire                        list_valid_i,
    input  wire [       `HL_CTX_W-1:0] list_ctx_i,
    input  wire [           K_MAX-1:0] list_live_i,
    input  wire [ K_MAX*`HL_MET_W-1:0] list_metric_i,
    input  wire [K_MAX*`HL_PATH_W-1:0] list_path_i,
    input  wire [     `HL_SIGMA_W-1:0] list_sigma_i,
    input  wire [      `HL_NINV_W-1:0] list_ninv_i,
    input  wire [      `HL_PERM_W-1:0] list_perm_i,
    input  wire [     `HL_GZERO_W-1:0] list_gzero_i,
    output wire                        llr_valid_o,
    output wire [       `HL_CTX_W-1:0] llr_ctx_o,
    output wire [  `HL_LLR_DATA_W-1:0] llr_data_o,
    output wire                        ev_sat_llr_o
);

  localparam AXIS_LATENCY = 6;
  localparam LIN_LATENCY = `HL_T_WR_LIN - `HL_T_EST;
  localparam TREE_LATENCY = `HL_T_WR_TREE - `HL_T_LIST;
  localparam PACK_LATENCY = 2;
  localparam LIN_TO_PACK = LIN_LATENCY - PACK_LATENCY;
  localparam TREE_TO_PACK = TREE_LATENCY - PACK_LATENCY;
  // Axis inputs are registered once and the Q half runs one cycle after the I half.
  localparam LIN_DELAY = LIN_TO_PACK - AXIS_LATENCY - 2;
  localparam STREAMS = 4;
  localparam MS = MAX_STREAMS;  // streams with LLR hardware
  localparam AXES = 2 * STREAMS;
  localparam SLOTS = 6;
  localparam NB_W = 3;
  localparam OFF_W = 6;
  localparam POS_W = `HL_U_W - `HL_U_F - 2;
  localparam CU = 2 * `HL_U_W;
  localparam LW = `HL_LLR_W;
  localparam AXIS_W = SLOTS * LW;
  localparam HALF_W = MS * AXIS_W;
  localparam BUILT_W = 2 * MS * AXIS_W;
  localparam MOD_FIELD_W = STREAMS * `HL_MOD_W;

  integer s;
  integer i;

  // LABEL GEOMETRY
  function automatic [NB_W-1:0] bits_of;
    input [`HL_MOD_W-1:0] code;
    begin
      if (code == `HL_MOD_BPSK) begin
        bits_of = 3'd1;
      end else begin
        bits_of = code;
      end
    end
  endfunction

  // LINEAR INPUT
  // Streams are taken in original order here, so the axis units work on stream s.
  wire [MOD_FIELD_W-1:0] est_mods = est_ctx_i[`HL_CTX_MW_LSB+`HL_MW_MOD_LSB+:MOD_FIELD_W];
  wire [`HL_GEO_W-1:0] est_nss_m1 = est_ctx_i[`HL_CTX_NSS_LSB+:`HL_GEO_W];
  wire [`HL_DET_W-1:0] est_det = est_ctx_i[`HL_CTX_MW_LSB+`HL_MW_DET_LSB+:`HL_DET_W];
  wire lin_valid = est_valid_i & (est_det != `HL_DET_KBEST);

  reg [`HL_MOD_W-1:0] mod;
  reg [NB_W-1:0] nb;
  reg used;

  reg [MS*CU-1:0] u_reg;
  reg [MS*CU-1:0] u_next;
  reg [MS*`HL_GL_W-1:0] gl_reg;
  reg [MS*`HL_GL_W-1:0] gl_next;
  reg [MS*POS_W-1:0] msb_reg;
  reg [MS*POS_W-1:0] msb_next;
  reg [MS*POS_W-1:0] sign_bits_reg;
  reg [MS*POS_W-1:0] sign_bits_next;
  reg [MS*SLOTS-1:0] on_i_reg;
  reg [MS*SLOTS-1:0] on_i_next;
  reg [MS*SLOTS-1:0] on_q_reg;
  reg [MS*SLOTS-1:0] on_q_next;
  reg [`HL_CLIP_W-1:0] clip_reg;
  reg [`HL_CLIP_W-1:0] clip_next;
  reg first_half_reg;
  reg first_half_next;

  always @(*) begin
    u_next = u_reg;
    gl_next = gl_reg;
    msb_next = msb_reg;
    sign_bits_next = sign_bits_reg;
    on_i_next = on_i_reg;
    on_q_next = on_q_reg;
    for (s = 0; s < MS; s = s + 1) begin
      mod  = est_mods[s*`HL_MOD_W+:`HL_MOD_W];
      nb   = bits_of(mod);
      used = s[1:0] <= est_nss_m1;
      if (est_valid_i) begin
        u_next[s*CU+:CU] = est_u_i[0+:CU];
        gl_next[s*`HL_GL_W+:`HL_GL_W] = est_gl_i[0+:`HL_GL_W];
        for (i = 1; i < MS; i = i + 1) begin
          if (est_perm_i[2*i+:2] == s[1:0]) begin
            u_next[s*CU+:CU] = est_u_i[i*CU+:CU];
            gl_next[s*`HL_GL_W+:`HL_GL_W] = est_gl_i[i*`HL_GL_W+:`HL_GL_W];
          end
        end
        // label MSB, bits of the slice that copy its sign, slots in use
        msb_next[s*POS_W+:POS_W] = 6'd1 << (nb - 3'd1);
        sign_bits_next[s*POS_W+:POS_W] = ~((6'd1 << (nb - 3'd1)) - 6'd1);
        on_i_next[s*SLOTS+:SLOTS] = ((6'd1 << nb) - 6'd1) & {SLOTS{used}};
        on_q_next[s*SLOTS+:SLOTS] = ((6'd1 << nb) - 6'd1) & {SLOTS{used && (mod != `HL_MOD_BPSK)}};
      end
    end
    clip_next = est_valid_i ? est_ctx_i[`HL_CTX_MW_LSB+`HL_MW_CLIP_LSB+:`HL_CLIP_W] : clip_reg;
    first_half_next = est_valid_i;
  end

  always @(posedge clk) begin
    u_reg <= u_next;
    gl_reg <= gl_next;
    msb_reg <= msb_next;
    sign_bits_reg <= sign_bits_next;
    on_i_reg <= on_i_next;
    on_q_reg <= on_q_next;
    clip_reg <= clip_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      first_half_reg <= 1'b0;
    end else begin
      first_half_reg <= first_half_next;
    end
  end

  // LINEAR AXES
  // One unit per stream takes the I axis in the cycle after est_valid and the Q
  // axis in the next, which is free because vectors come every other cycle.
  wire [HALF_W-1:0] half_llr;
  wire [MS-1:0] half_sat;

  genvar g;
  generate
    for (g = 0; g < MS; g = g + 1) begin : g_axis
      hl_llr_axis #(
          .SLOTS(SLOTS),
          .POS_W(POS_W)
      ) u_axis (
          .clk        (clk),
          .u_i        (first_half_reg ? u_reg[g*CU+:`HL_U_W] : u_reg[g*CU+`HL_U_W+:`HL_U_W]),
          .gl_i       (gl_reg[g*`HL_GL_W+:`HL_GL_W]),
          .msb_i      (msb_reg[g*POS_W+:POS_W]),
          .sign_bits_i(sign_bits_reg[g*POS_W+:POS_W]),
          .on_i       (first_half_reg ? on_i_reg[g*SLOTS+:SLOTS] : on_q_reg[g*SLOTS+:SLOTS]),
          .clip_i     (clip_reg),
          .llr_o      (half_llr[g*AXIS_W+:AXIS_W]),
          .sat_o      (half_sat[g])
      );
    end
  endgenerate

  // LINEAR ALIGNMENT
  wire [HALF_W-1:0] half_llr_late;

  hl_lin_rdelay #(
      .WIDTH(HALF_W),
      .DEPTH(LIN_DELAY)
  ) u_lin_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (half_llr),
      .q_o  (half_llr_late)
  );

  reg [LIN_DELAY-1:0] half_sat_reg;
  reg [LIN_DELAY-1:0] half_sat_next;
  reg [HALF_W-1:0] i_llr_reg;
  reg [HALF_W-1:0] i_llr_next;
  reg i_sat_reg;
  reg i_sat_next;

  always @(*) begin
    half_sat_next = {half_sat_reg[LIN_DELAY-2:0], |half_sat};
    i_llr_next = half_llr_late;
    i_sat_next = half_sat_reg[LIN_DELAY-1];
  end

  always @(posedge clk) begin
    half_sat_reg <= half_sat_next;
    i_llr_reg <= i_llr_next;
    i_sat_reg <= i_sat_next;
  end

  reg [BUILT_W-1:0] lin_llr;

  always @(*) begin
    for (s = 0; s < MS; s = s + 1) begin
      lin_llr[(2*s)*AXIS_W+:AXIS_W]   = i_llr_reg[s*AXIS_W+:AXIS_W];
      lin_llr[(2*s+1)*AXIS_W+:AXIS_W] = half_llr_late[s*AXIS_W+:AXIS_W];
    end
  end

  wire lin_sat = i_sat_reg | half_sat_reg[LIN_DELAY-1];

  wire [`HL_CTX_W-1:0] lin_ctx;

  hl_lin_rdelay #(
      .WIDTH(`HL_CTX_W),
      .DEPTH(LIN_TO_PACK)
  ) u_lin_ctx_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (est_ctx_i),
      .q_o  (lin_ctx)
  );

  // LIST PATH
  wire [AXES*AXIS_W-1:0] tree_llr;
  wire tree_sat;

  hl_llr_tree #(
      .K_MAX      (K_MAX),
      .MAX_STREAMS(MAX_STREAMS)
  ) u_tree (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid_i (list_valid_i),
      .mod_i   (list_ctx_i[`HL_CTX_MW_LSB+`HL_MW_MOD_LSB+:MOD_FIELD_W]),
      .nss_m1_i(list_ctx_i[`HL_CTX_NSS_LSB+:2]),
      .clip_i  (list_ctx_i[`HL_CTX_MW_LSB+`HL_MW_CLIP_LSB+:`HL_CLIP_W]),
      .scale_i (list_ctx_i[`HL_CTX_MW_LSB+`HL_MW_SCALE_LSB+:`HL_SCALE_W]),
      .live_i  (list_live_i),
      .metric_i(list_metric_i),
      .path_i  (list_path_i),
      .sigma_i (list_sigma_i),
      .ninv_i  (list_ninv_i),
      .perm_i  (list_perm_i),
      .gzero_i (list_gzero_i),
      .llr_o   (tree_llr),
      .sat_o   (tree_sat)
  );

  wire [`HL_CTX_W-1:0] tree_ctx;

  hl_lin_rdelay #(
      .WIDTH(`HL_CTX_W),
      .DEPTH(TREE_TO_PACK)
  ) u_tree_ctx_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (list_ctx_i),
      .q_o  (tree_ctx)
  );

  // VALID PIPES
  reg [ LIN_TO_PACK-1:0] lin_line_reg;
  reg [ LIN_TO_PACK-1:0] lin_line_next;
  reg [TREE_TO_PACK-1:0] tree_line_reg;
  reg [TREE_TO_PACK-1:0] tree_line_next;

  always @(*) begin
    lin_line_next  = {lin_line_reg[LIN_TO_PACK-2:0], lin_valid};
    tree_line_next = {tree_line_reg[TREE_TO_PACK-2:0], list_valid_i};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lin_line_reg  <= {LIN_TO_PACK{1'b0}};
      tree_line_reg <= {TREE_TO_PACK{1'b0}};
    end else begin
      lin_line_reg  <= lin_line_next;
      tree_line_reg <= tree_line_next;
    end
  end

  // The admission gap keeps the two classes out of the packer in the same cycle.
  wire lin_write = lin_line_reg[LIN_TO_PACK-1];
  wire tree_write = tree_line_reg[TREE_TO_PACK-1];

  // PACKER INPUT
  wire [`HL_CTX_W-1:0] ctx_p = tree_write ? tree_ctx : lin_ctx;
  wire [BUILT_W-1:0] llr_p = tree_write ? tree_llr[0+:BUILT_W] : lin_llr;
  wire [MOD_FIELD_W-1:0] mods_p = ctx_p[`HL_CTX_MW_LSB+`HL_MW_MOD_LSB+:MOD_FIELD_W];
  wire [`HL_GEO_W-1:0] nss_m1_p = ctx_p[`HL_CTX_NSS_LSB+:`HL_GEO_W];
  wire err_p = ctx_p[`HL_CTX_ERR_BIT];

  reg [`HL_MOD_W-1:0] code;
  reg [OFF_W-1:0] len;
  reg [OFF_W-1:0] off;
  reg [MS*NB_W-1:0] nb_p;
  reg [MS-1:0] bpsk_p;
  reg [MS-1:0] used_p;
  reg [MS*OFF_W-1:0] off_p;

  always @(*) begin
    off = {OFF_W{1'b0}};
    for (s = 0; s < MS; s = s + 1) begin
      code = mods_p[s*`HL_MOD_W+:`HL_MOD_W];
      nb_p[s*NB_W+:NB_W] = bits_of(code);
      bpsk_p[s] = code == `HL_MOD_BPSK;
      used_p[s] = s[1:0] <= nss_m1_p;
      if (!used_p[s]) begin
        len = {OFF_W{1'b0}};
      end else if (bpsk_p[s]) begin
        len = {{(OFF_W - 1) {1'b0}}, 1'b1};
      end else begin
        len = {{(OFF_W - NB_W - 1) {1'b0}}, nb_p[s*NB_W+:NB_W], 1'b0};
      end
      off_p[s*OFF_W+:OFF_W] = off;
      off = off + len;
    end
  end

  // PACKING
  hl_llr_pack #(
      .SLOTS      (SLOTS),
      .NB_W       (NB_W),
      .OFF_W      (OFF_W),
      .MAX_STREAMS(MAX_STREAMS)
  ) u_pack (
      .clk   (clk),
      .llr_i (llr_p),
      .nb_i  (nb_p),
      .bpsk_i(bpsk_p),
      .used_i(used_p),
      .off_i (off_p),
      .err_i (err_p),
      .data_o(llr_data_o)
  );

  // OUTPUT ALIGNMENT
  reg [PACK_LATENCY*`HL_CTX_W-1:0] ctx_reg;
  reg [PACK_LATENCY*`HL_CTX_W-1:0] ctx_next;
  reg [PACK_LATENCY-1:0] sat_reg;
  reg [PACK_LATENCY-1:0] sat_next;
  reg [PACK_LATENCY-1:0] valid_reg;
  reg [PACK_LATENCY-1:0] valid_next;

  always @(*) begin
    ctx_next   = {ctx_reg[0+:(PACK_LATENCY-1)*`HL_CTX_W], ctx_p};
    sat_next   = {sat_reg[0+:PACK_LATENCY-1], (tree_write ? tree_sat : lin_sat) & ~err_p};
    valid_next = {valid_reg[0+:PACK_LATENCY-1], lin_write | tree_write};
  end

  always @(posedge clk) begin
    ctx_reg <= ctx_next;
    sat_reg <= sat_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {PACK_LATENCY{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  // STREAMS A SMALLER BUILD LACKS
  generate
    if (MS < STREAMS) begin : g_streams_unused
      wire unused_streams = ^{est_u_i[`HL_EST_U_W-1:MS*CU], est_gl_i[`HL_EST_GL_W-1:MS*`HL_GL_W],
          est_perm_i[`HL_PERM_W-1:2*MS], est_mods[MOD_FIELD_W-1:MS*`HL_MOD_W],
          mods_p[MOD_FIELD_W-1:MS*`HL_MOD_W], tree_llr[AXES*AXIS_W-1:BUILT_W]};
    end
  endgenerate

  assign llr_valid_o  = valid_reg[PACK_LATENCY-1];
  assign llr_ctx_o    = ctx_reg[(PACK_LATENCY-1)*`HL_CTX_W+:`HL_CTX_W];
  assign ev_sat_llr_o = valid_reg[PACK_LATENCY-1] & sat_reg[PACK_LATENCY-1];

endmodule
