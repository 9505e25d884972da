// Corrected metrics of a K-best list: the sigma^2 |x|^2 bias is taken off every entry.
`include "hl_defs.vh"

module hl_llr_bias #(
    parameter K_MAX = 16,
    parameter MAX_STREAMS = 4
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             valid_i,
    input  wire [      K_MAX*`HL_MET_W-1:0] metric_i,
    input  wire [     K_MAX*`HL_PATH_W-1:0] path_i,
    input  wire [          `HL_SIGMA_W-1:0] sigma_i,
    input  wire [MAX_STREAMS*`HL_MOD_W-1:0] mod_i,     // modulation of sorted stream i
    input  wire [          MAX_STREAMS-1:0] used_i,    // sorted stream below nss
    output wire [       K_MAX*`HL_CM_W-1:0] cm_o       // six cycles later
);

  localparam STREAMS = MAX_STREAMS;
  localparam MW = `HL_MET_W;
  localparam CW = `HL_CM_W;
  localparam LV = `HL_LVL_W;
  localparam SIG2_W = 2 * `HL_SIGMA_W;
  localparam A2_LO_W = 12;
  localparam A2_HI_W = `HL_A2_W - A2_LO_W;
  localparam PP_W = SIG2_W + A2_HI_W;
  localparam C_FRAC = 32;
  localparam C_W = 27;  // c[i] is at most (2^17 - 1)^2 * 2^24 / 2^32
  localparam SQ_W = 2 * LV;
  localparam Q_W = SQ_W + 1;
  localparam P_W = 28;  // c[i] * q stays below 2^28 for every modulation
  localparam CM_SHIFT = 16;  // S is rounded to 16 fraction bits
  localparam SUM_W = MW + CM_SHIFT + 1;
  localparam [CM_SHIFT-1:0] CM_ROUND = {1'b0, {(CM_SHIFT - 1) {1'b1}}};
  localparam MODS = 7;
  localparam HALF = K_MAX / 2;
  localparam QE_W = STREAMS * Q_W;  // q of one entry
  localparam ML_W = K_MAX * MW;
  localparam VALID_DEPTH = 4;

  integer e;
  integer i;
  integer k;

  // A2 TABLE
  function automatic [`HL_A2_W-1:0] a2_of;
    input integer code;
    begin
      case (code)
        0: a2_of = 25'd16777216;
        1: a2_of = 25'd8388608;
        2: a2_of = 25'd1677722;
        3: a2_of = 25'd399458;
        4: a2_of = 25'd98690;
        5: a2_of = 25'd24600;
        default: a2_of = 25'd6146;
      endcase
    end
  endfunction

  // LEVEL SQUARES
  // |L| = |2m - P + 1| for the level index m, masked to the axis of the stream.
  reg [`HL_MOD_W-1:0] mod;
  reg [LV-1:0] top;
  reg [LV-1:0] m_i;
  reg [LV-1:0] m_q;
  reg [LV:0] diff_i;
  reg [LV:0] diff_q;
  reg [LV-1:0] mag_i;
  reg [LV-1:0] mag_q;
  reg [SQ_W-1:0] sq_i;
  reg [SQ_W-1:0] sq_q;
  reg [K_MAX*QE_W-1:0] q_reg;
  reg [K_MAX*QE_W-1:0] q_next;
  reg [4*ML_W-1:0] metric_line_reg;
  reg [4*ML_W-1:0] metric_line_next;
  reg [SIG2_W-1:0] sig2_reg;
  reg [SIG2_W-1:0] sig2_next;
  reg [2*STREAMS*`HL_MOD_W-1:0] mod_reg;
  reg [2*STREAMS*`HL_MOD_W-1:0] mod_next;

  wire [ML_W-1:0] metric_last = metric_line_reg[3*ML_W+:ML_W];

  always @(*) begin
    for (i = 0; i < STREAMS; i = i + 1) begin
      mod = mod_i[i*`HL_MOD_W+:`HL_MOD_W];
      top = (mod == `HL_MOD_BPSK) ? 6'd1 : ((6'd1 << mod) - 6'd1);
      for (e = 0; e < K_MAX; e = e + 1) begin
        m_i = path_i[e*`HL_PATH_W+i*`HL_SYM_W+:LV] & top;
        m_q = path_i[e*`HL_PATH_W+i*`HL_SYM_W+LV+:LV] & top;
        diff_i = {m_i, 1'b0} - {1'b0, top};
        diff_q = {m_q, 1'b0} - {1'b0, top};
        mag_i = diff_i[LV] ? (~diff_i[LV-1:0] + 1'b1) : diff_i[LV-1:0];
        mag_q = diff_q[LV] ? (~diff_q[LV-1:0] + 1'b1) : diff_q[LV-1:0];
        if (mod == `HL_MOD_BPSK) begin
          mag_q = {LV{1'b0}};
        end
        sq_i = {{LV{1'b0}}, mag_i} * {{LV{1'b0}}, mag_i};
        sq_q = {{LV{1'b0}}, mag_q} * {{LV{1'b0}}, mag_q};
        q_next[e*QE_W+i*Q_W+:Q_W] = {1'b0, sq_i} + {1'b0, sq_q};
        if (!used_i[i]) begin
          q_next[e*QE_W+i*Q_W+:Q_W] = {Q_W{1'b0}};
        end
      end
    end
    mod_next = {mod_reg[0+:STREAMS*`HL_MOD_W], mod_i};
    sig2_next = sigma_i * sigma_i;
    metric_line_next = {metric_line_reg[0+:3*ML_W], metric_i};
  end

  always @(posedge clk) begin
    q_reg <= q_next;
    mod_reg <= mod_next;
    metric_line_reg <= metric_line_next;
    sig2_reg <= sig2_next;
  end

  // NOISE CONSTANTS
  // sigma^2 times the A2 of every modulation, in two halves of the constant.
  reg [MODS*PP_W-1:0] pp_lo_reg;
  reg [MODS*PP_W-1:0] pp_lo_next;
  reg [MODS*PP_W-1:0] pp_hi_reg;
  reg [MODS*PP_W-1:0] pp_hi_next;
  reg [ `HL_A2_W-1:0] a2;

  always @(*) begin
    for (k = 0; k < MODS; k = k + 1) begin
      a2 = a2_of(k);
      pp_lo_next[k*PP_W+:PP_W] = sig2_reg * a2[A2_LO_W-1:0];
      pp_hi_next[k*PP_W+:PP_W] = sig2_reg * a2[`HL_A2_W-1:A2_LO_W];
    end
  end

  always @(posedge clk) begin
    pp_lo_reg <= pp_lo_next;
    pp_hi_reg <= pp_hi_next;
  end

  // c[i] = rnd(sigma^2 A2, 32)
  // c is held for the second half of the list, while the stages in front already
  // carry whatever the idle inputs hold.
  reg [VALID_DEPTH-1:0] valid_reg;
  reg [VALID_DEPTH-1:0] valid_next;

  localparam CP_W = PP_W + A2_LO_W;
  localparam [CP_W-1:0] C_HALF = {{(CP_W - C_FRAC) {1'b0}}, 1'b1, {(C_FRAC - 1) {1'b0}}};

  reg [CP_W-1:0] c_full;
  localparam QL_W = K_MAX * QE_W;

  reg [`HL_MOD_W-1:0] mod_late;
  reg [STREAMS*C_W-1:0] c_reg;
  reg [STREAMS*C_W-1:0] c_next;
  reg [2*QL_W-1:0] q2_reg;
  reg [2*QL_W-1:0] q2_next;
  reg [C_FRAC-1:0] unused_c_bits;

  wire [QL_W-1:0] q2_last = q2_reg[QL_W+:QL_W];

  always @(*) begin
    unused_c_bits = {C_FRAC{1'b0}};
    for (i = 0; i < STREAMS; i = i + 1) begin
      mod_late = mod_reg[(STREAMS+i)*`HL_MOD_W+:`HL_MOD_W];
      c_full = ({{(CP_W - PP_W) {1'b0}}, pp_hi_reg[mod_late*PP_W+:PP_W]} << A2_LO_W)
             + {{(CP_W - PP_W) {1'b0}}, pp_lo_reg[mod_late*PP_W+:PP_W]} + C_HALF;
      c_next[i*C_W+:C_W] = valid_reg[1] ? c_full[C_FRAC+:C_W] : c_reg[i*C_W+:C_W];
      unused_c_bits = unused_c_bits ^ c_full[C_FRAC-1:0];
    end
    q2_next = {q2_reg[0+:QL_W], q_reg};
  end

  always @(posedge clk) begin
    c_reg  <= c_next;
    q2_reg <= q2_next;
  end

  // BIAS PRODUCTS
  // The multipliers take the first half of the list in the cycle after c is ready
  // and the second half in the next, which is free because lists come every other
  // cycle. The corrected metrics of the two halves follow one cycle apart.
  reg [HALF*QE_W-1:0] q_late_reg;
  reg [HALF*QE_W-1:0] q_late_next;
  reg [HALF*MW-1:0] metric_late_reg;
  reg [HALF*MW-1:0] metric_late_next;
  reg [Q_W-1:0] q_mul;
  reg [HALF*STREAMS*P_W-1:0] p_reg;
  reg [HALF*STREAMS*P_W-1:0] p_next;

  always @(*) begin
    valid_next = {valid_reg[VALID_DEPTH-2:0], valid_i};
    q_late_next = q2_last[HALF*QE_W+:HALF*QE_W];
    metric_late_next = metric_last[HALF*MW+:HALF*MW];
    for (e = 0; e < HALF; e = e + 1) begin
      for (i = 0; i < STREAMS; i = i + 1) begin
        q_mul = valid_reg[2] ? q2_last[e*QE_W+i*Q_W+:Q_W] : q_late_reg[e*QE_W+i*Q_W+:Q_W];
        p_next[(e*STREAMS+i)*P_W+:P_W] = c_reg[i*C_W+:C_W] * q_mul;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {VALID_DEPTH{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  always @(posedge clk) begin
    q_late_reg <= q_late_next;
    p_reg <= p_next;
    metric_late_reg <= metric_late_next;
  end

  // CORRECTED METRICS
  // M - rnd(S, 16) is formed as (2^16 M + 2^15 - 1 - S) >> 16, one carry-save sum.
  reg signed [SUM_W-1:0] cm_full;
  reg [MW-1:0] metric;
  reg [HALF*CW-1:0] cm_reg;
  reg [HALF*CW-1:0] cm_next;
  reg [HALF*CW-1:0] cm_first_reg;
  reg [HALF*CW-1:0] cm_first_next;
  reg [CM_SHIFT-1:0] unused_cm_bits;

  always @(*) begin
    unused_cm_bits = {CM_SHIFT{1'b0}};
    for (e = 0; e < HALF; e = e + 1) begin
      metric  = valid_reg[3] ? metric_last[e*MW+:MW] : metric_late_reg[e*MW+:MW];
      cm_full = $signed({1'b0, metric, CM_ROUND});
      for (i = 0; i < STREAMS; i = i + 1) begin
        cm_full = cm_full - $signed({{(SUM_W - P_W) {1'b0}}, p_reg[(e*STREAMS+i)*P_W+:P_W]});
      end
      cm_next[e*CW+:CW] = cm_full[CM_SHIFT+:CW];
      unused_cm_bits = unused_cm_bits ^ cm_full[CM_SHIFT-1:0];
    end
    cm_first_next = cm_reg;
  end

  always @(posedge clk) begin
    cm_reg <= cm_next;
    cm_first_reg <= cm_first_next;
  end

  assign cm_o = {cm_reg, cm_first_reg};

endmodule
