// Sorted QR of one channel tone by CORDIC Givens steps, one tone every four cycles.
`include "hl_defs.vh"

module hl_qrd_core (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    in_valid_i,
    input  wire                    in_real_i,
    input  wire                    in_last_i,
    input  wire [  `HL_TONE_W-1:0] in_tone_i,
    input  wire                    in_bank_i,
    input  wire [  `HL_HMAT_W-1:0] in_h_i,
    input  wire [   `HL_EXP_W-1:0] in_exp_i,
    input  wire [ `HL_SIGMA_W-1:0] in_sigma_i,
    input  wire                    in_clamp_i,
    input  wire [             1:0] in_nss_m1_i,
    input  wire [             1:0] in_nrx_m1_i,
    output wire                    out_valid_o,
    output wire                    out_real_o,
    output wire                    out_last_o,
    output wire [  `HL_TONE_W-1:0] out_tone_o,
    output wire                    out_bank_o,
    output wire [`HL_QR_MAT_W-1:0] out_r_o,
    output wire [`HL_QR_MAT_W-1:0] out_b_o,
    output wire [  `HL_PERM_W-1:0] out_perm_o,
    output wire [ `HL_SIGMA_W-1:0] out_sigma_o,
    output wire [   `HL_EXP_W-1:0] out_exp_o,
    output wire                    out_clamp_o,
    output wire [             1:0] out_nss_m1_o
);

  localparam QW = `HL_QR_W;
  localparam CW = 2 * QW;
  localparam NW = `HL_NORM_W;
  localparam SW = `HL_SAMPLE_W;
  localparam H_SHIFT = 7;  // Q1.15 sample to working format
  localparam SIGMA_W = `HL_SIGMA_W;
  localparam STEP_FRAMES = 20;  // 80 cycles per column step
  localparam VALID_FRAMES = 81;  // launch to output assembly
  localparam [1:0] LAUNCH_PHASE = 2'd1;  // step 0 then starts on phase 0
  localparam [QW-1:0] ONE = {{(QW - `HL_QR_F - 1) {1'b0}}, 1'b1, {`HL_QR_F{1'b0}}};

  // side bundle: tone, bank, real, last, exp, clamp, output countdown
  localparam SIDE_W = `HL_TONE_W + 1 + 1 + 1 + `HL_EXP_W + 1 + 2;

  wire unused_nrx = ^in_nrx_m1_i;

  // FRAME PHASE
  reg [1:0] phase_reg;
  reg [1:0] phase_next;

  always @(*) begin
    phase_next = phase_reg + 2'd1;
  end

  always @(posedge clk) begin
    if (!rst_n) phase_reg <= 2'd0;
    else phase_reg <= phase_next;
  end

  // INPUT HOLD
  // A tone waits here for the next launch phase; the wait is given back before the output.
  reg  [`HL_HMAT_W-1:0] hold_h_reg;
  reg  [    SIDE_W-1:0] hold_side_reg;
  reg  [   SIGMA_W-1:0] hold_sigma_reg;
  reg  [           1:0] hold_nss_reg;
  reg  [`HL_HMAT_W-1:0] hold_h_next;
  reg  [    SIDE_W-1:0] hold_side_next;
  reg  [   SIGMA_W-1:0] hold_sigma_next;
  reg  [           1:0] hold_nss_next;
  reg                   pend_reg;
  reg                   pend_next;
  wire                  launch = pend_reg && (phase_reg == LAUNCH_PHASE);
  wire [           1:0] countdown = phase_reg - LAUNCH_PHASE;

  always @(*) begin
    hold_h_next     = hold_h_reg;
    hold_side_next  = hold_side_reg;
    hold_sigma_next = hold_sigma_reg;
    hold_nss_next   = hold_nss_reg;
    if (in_valid_i) begin
      hold_h_next = in_h_i;
      hold_side_next = {
        countdown, in_clamp_i, in_exp_i, in_last_i, in_real_i, in_bank_i, in_tone_i
      };
      hold_sigma_next = in_sigma_i;
      hold_nss_next = in_nss_m1_i;
    end
    pend_next = in_valid_i || (pend_reg && !launch);
  end

  always @(posedge clk) begin
    hold_h_reg     <= hold_h_next;
    hold_side_reg  <= hold_side_next;
    hold_sigma_reg <= hold_sigma_next;
    hold_nss_reg   <= hold_nss_next;
  end

  always @(posedge clk) begin
    if (!rst_n) pend_reg <= 1'b0;
    else pend_reg <= pend_next;
  end

  // EXTENDED MATRIX
  wire [4*8*CW-1:0] first_rows;

  genvar r, c;
  generate
    for (r = 0; r < 4; r = r + 1) begin : g_row
      for (c = 0; c < 4; c = c + 1) begin : g_col
        wire [SW-1:0] h_re = hold_h_reg[(4*c+r)*2*SW+:SW];
        wire [SW-1:0] h_im = hold_h_reg[(4*c+r)*2*SW+SW+:SW];
        assign first_rows[(8*r+c)*CW+:QW] = {
          {(QW - SW - H_SHIFT) {h_re[SW-1]}}, h_re, {H_SHIFT{1'b0}}
        };
        assign first_rows[(8*r+c)*CW+QW+:QW] = {
          {(QW - SW - H_SHIFT) {h_im[SW-1]}}, h_im, {H_SHIFT{1'b0}}
        };
        assign first_rows[(8*r+4+c)*CW+:CW] = (r == c) ? {{QW{1'b0}}, ONE} : {CW{1'b0}};
      end
    end
  endgenerate

  wire [ 4*8*CW-1:0] step0_rows;
  wire [SIGMA_W-1:0] step0_sigma;
  wire [        1:0] step0_nss;
  wire [ SIDE_W-1:0] step0_side;

  hl_qrd_fdelay #(
      .WIDTH (4 * 8 * CW + SIGMA_W + 2 + SIDE_W),
      .FRAMES(1)
  ) u_launch (
      .clk   (clk),
      .rst_n (rst_n),
      .load_i(phase_reg == LAUNCH_PHASE),
      .data_i({hold_side_reg, hold_nss_reg, hold_sigma_reg, first_rows}),
      .data_o({step0_side, step0_nss, step0_sigma, step0_rows})
  );

  // INITIAL NORMS
  // sq(h << 7) is h * h >> 2 and sq(sigma << 6) is sigma * sigma >> 4, taken on the narrow codes.
  localparam PW = 2 * SW;
  localparam SPW = 2 * SIGMA_W;
  localparam H_SQ_SHIFT = 2;
  localparam SIGMA_SQ_SHIFT = 4;
  reg [PW-1:0] square_reg[0:31];
  reg [PW-1:0] square_next[0:31];
  reg [SPW-1:0] sigma_square_reg;
  reg [SPW-1:0] sigma_square_next;
  reg [NW-1:0] group_reg[0:11];
  reg [NW-1:0] group_next[0:11];
  reg [4*NW-1:0] norm_reg;
  reg [4*NW-1:0] norm_next;
  reg signed [SW-1:0] sample;
  reg [NW-1:0] term[0:8];

  integer n, g;
  always @(*) begin
    for (n = 0; n < 32; n = n + 1) begin
      sample = hold_h_reg[n*SW+:SW];
      square_next[n] = sample * sample;
    end
    sigma_square_next = hold_sigma_reg * hold_sigma_reg;
  end

  // Column c holds samples 8c to 8c + 7 of the bundle.
  always @(*) begin
    for (g = 0; g < 4; g = g + 1) begin
      for (n = 0; n < 8; n = n + 1) begin
        term[n] = {{(NW - PW + H_SQ_SHIFT) {1'b0}}, square_reg[8*g+n][PW-1:H_SQ_SHIFT]};
      end
      term[8] = {{(NW - SPW + SIGMA_SQ_SHIFT) {1'b0}}, sigma_square_reg[SPW-1:SIGMA_SQ_SHIFT]};
      group_next[3*g] = term[0] + term[1] + term[2];
      group_next[3*g+1] = term[3] + term[4] + term[5];
      group_next[3*g+2] = term[6] + term[7] + term[8];
    end
  end

  always @(*) begin
    for (g = 0; g < 4; g = g + 1) begin
      norm_next[g*NW+:NW] = group_reg[3*g] + group_reg[3*g+1] + group_reg[3*g+2];
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < 32; n = n + 1) square_reg[n] <= square_next[n];
    sigma_square_reg <= sigma_square_next;
    for (n = 0; n < 12; n = n + 1) group_reg[n] <= group_next[n];
    norm_reg <= norm_next;
  end

  wire unused_square = ^{square_reg[0][H_SQ_SHIFT-1:0], square_reg[1][H_SQ_SHIFT-1:0], sigma_square_reg[SIGMA_SQ_SHIFT-1:0]};

  // COLUMN STEPS
  wire [4*7*CW-1:0] step1_rows;
  wire [4*6*CW-1:0] step2_rows;
  wire [4*5*CW-1:0] step3_rows;
  wire [4*4*CW-1:0] step4_rows;
  wire [3*NW-1:0] step1_norms;
  wire [2*NW-1:0] step2_norms;
  wire [NW-1:0] step3_norms;
  wire [NW-1:0] step4_norms;
  wire [5:0] step1_cols;
  wire [3:0] step2_cols;
  wire [1:0] step3_cols;
  wire [1:0] step4_cols;
  wire [SIGMA_W-1:0] step_sigma[1:4];
  wire [1:0] step_nss[1:4];
  wire [SIDE_W-1:0] step_side[1:4];
  wire [1:0] pivot[0:3];
  wire [QW-1:0] diag[0:3];
  wire [3*CW-1:0] rrow0;
  wire [2*CW-1:0] rrow1;
  wire [CW-1:0] rrow2;
  wire [CW-1:0] rrow3;
  wire [4*CW-1:0] brow[0:3];

  hl_qrd_step #(
      .STEP  (0),
      .SIDE_W(SIDE_W)
  ) u_step0 (
      .clk     (clk),
      .rst_n   (rst_n),
      .phase_i (phase_reg),
      .rows_i  (step0_rows),
      .norms_i (norm_reg),
      .cols_i  (8'b11_10_01_00),
      .sigma_i (step0_sigma),
      .nss_m1_i(step0_nss),
      .side_i  (step0_side),
      .rows_o  (step1_rows),
      .norms_o (step1_norms),
      .cols_o  (step1_cols),
      .pivot_o (pivot[0]),
      .sigma_o (step_sigma[1]),
      .nss_m1_o(step_nss[1]),
      .side_o  (step_side[1]),
      .diag_o  (diag[0]),
      .rrow_o  (rrow0),
      .brow_o  (brow[0])
  );

  hl_qrd_step #(
      .STEP  (1),
      .SIDE_W(SIDE_W)
  ) u_step1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .phase_i (phase_reg),
      .rows_i  (step1_rows),
      .norms_i (step1_norms),
      .cols_i  (step1_cols),
      .sigma_i (step_sigma[1]),
      .nss_m1_i(step_nss[1]),
      .side_i  (step_side[1]),
      .rows_o  (step2_rows),
      .norms_o (step2_norms),
      .cols_o  (step2_cols),
      .pivot_o (pivot[1]),
      .sigma_o (step_sigma[2]),
      .nss_m1_o(step_nss[2]),
      .side_o  (step_side[2]),
      .diag_o  (diag[1]),
      .rrow_o  (rrow1),
      .brow_o  (brow[1])
  );

  hl_qrd_step #(
      .STEP  (2),
      .SIDE_W(SIDE_W)
  ) u_step2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .phase_i (phase_reg),
      .rows_i  (step2_rows),
      .norms_i (step2_norms),
      .cols_i  (step2_cols),
      .sigma_i (step_sigma[2]),
      .nss_m1_i(step_nss[2]),
      .side_i  (step_side[2]),
      .rows_o  (step3_rows),
      .norms_o (step3_norms),
      .cols_o  (step3_cols),
      .pivot_o (pivot[2]),
      .sigma_o (step_sigma[3]),
      .nss_m1_o(step_nss[3]),
      .side_o  (step_side[3]),
      .diag_o  (diag[2]),
      .rrow_o  (rrow2),
      .brow_o  (brow[2])
  );

  hl_qrd_step #(
      .STEP  (3),
      .SIDE_W(SIDE_W)
  ) u_step3 (
      .clk     (clk),
      .rst_n   (rst_n),
      .phase_i (phase_reg),
      .rows_i  (step3_rows),
      .norms_i (step3_norms),
      .cols_i  (step3_cols),
      .sigma_i (step_sigma[3]),
      .nss_m1_i(step_nss[3]),
      .side_i  (step_side[3]),
      .rows_o  (step4_rows),
      .norms_o (step4_norms),
      .cols_o  (step4_cols),
      .pivot_o (pivot[3]),
      .sigma_o (step_sigma[4]),
      .nss_m1_o(step_nss[4]),
      .side_o  (step_side[4]),
      .diag_o  (diag[3]),
      .rrow_o  (rrow3),
      .brow_o  (brow[3])
  );

  // Rows past the last step are the zeroed sigma rows.
  wire unused_tail = ^{step4_rows, step4_norms, step4_cols, rrow3};

  // FINISHED ROWS
  localparam DONE0_W = 2 + 6 + QW + 3 * CW + 4 * CW;
  localparam DONE1_W = 2 + 4 + QW + 2 * CW + 4 * CW;
  localparam DONE2_W = 2 + 2 + QW + CW + 4 * CW;

  wire [1:0] late_pivot[0:2];
  wire [5:0] late_cols0;
  wire [3:0] late_cols1;
  wire [1:0] late_cols2;
  wire [QW-1:0] late_diag[0:2];
  wire [3*CW-1:0] late_rrow0;
  wire [2*CW-1:0] late_rrow1;
  wire [CW-1:0] late_rrow2;
  wire [4*CW-1:0] late_brow[0:2];

  hl_qrd_fdelay #(
      .WIDTH (DONE0_W),
      .FRAMES(3 * STEP_FRAMES)
  ) u_done0 (
      .clk   (clk),
      .rst_n (rst_n),
      .load_i(phase_reg == 2'd0),
      .data_i({pivot[0], step1_cols, diag[0], rrow0, brow[0]}),
      .data_o({late_pivot[0], late_cols0, late_diag[0], late_rrow0, late_brow[0]})
  );

  hl_qrd_fdelay #(
      .WIDTH (DONE1_W),
      .FRAMES(2 * STEP_FRAMES)
  ) u_done1 (
      .clk   (clk),
      .rst_n (rst_n),
      .load_i(phase_reg == 2'd0),
      .data_i({pivot[1], step2_cols, diag[1], rrow1, brow[1]}),
      .data_o({late_pivot[1], late_cols1, late_diag[1], late_rrow1, late_brow[1]})
  );

  hl_qrd_fdelay #(
      .WIDTH (DONE2_W),
      .FRAMES(STEP_FRAMES)
  ) u_done2 (
      .clk   (clk),
      .rst_n (rst_n),
      .load_i(phase_reg == 2'd0),
      .data_i({pivot[2], step3_cols, diag[2], rrow2, brow[2]}),
      .data_o({late_pivot[2], late_cols2, late_diag[2], late_rrow2, late_brow[2]})
  );

  // OUTPUT ASSEMBLY
  // Off-diagonal entry (i, j) is the entry of row i whose column is perm[j].
  wire [1:0] perm[0:3];
  assign perm[0] = late_pivot[0];
  assign perm[1] = late_pivot[1];
  assign perm[2] = late_pivot[2];
  assign perm[3] = pivot[3];

  reg [`HL_QR_MAT_W-1:0] r_next;
  reg [`HL_QR_MAT_W-1:0] b_next;
  integer i, j;
  always @(*) begin
    r_next = {`HL_QR_MAT_W{1'b0}};
    r_next[0*CW+:QW] = late_diag[0];
    r_next[5*CW+:QW] = late_diag[1];
    r_next[10*CW+:QW] = late_diag[2];
    r_next[15*CW+:QW] = diag[3];
    for (j = 1; j < 4; j = j + 1) begin
      for (i = 0; i < 3; i = i + 1) begin
        if (late_cols0[2*i+:2] == perm[j]) r_next[j*CW+:CW] = late_rrow0[i*CW+:CW];
      end
    end
    for (j = 2; j < 4; j = j + 1) begin
      for (i = 0; i < 2; i = i + 1) begin
        if (late_cols1[2*i+:2] == perm[j]) r_next[(4+j)*CW+:CW] = late_rrow1[i*CW+:CW];
      end
    end
    r_next[11*CW+:CW] = late_rrow2;
    b_next = {brow[3], late_brow[2], late_brow[1], late_brow[0]};
  end

  wire unused_cols2 = ^late_cols2;

  reg [`HL_QR_MAT_W-1:0] out_r_reg;
  reg [`HL_QR_MAT_W-1:0] out_b_reg;
  reg [`HL_PERM_W-1:0] out_perm_reg;
  reg [SIGMA_W-1:0] out_sigma_reg;
  reg [1:0] out_nss_reg;
  reg [SIDE_W-1:0] out_side_reg;
  reg [`HL_QR_MAT_W-1:0] out_r_next;
  reg [`HL_QR_MAT_W-1:0] out_b_next;
  reg [`HL_PERM_W-1:0] out_perm_next;
  reg [SIGMA_W-1:0] out_sigma_next;
  reg [1:0] out_nss_next;
  reg [SIDE_W-1:0] out_side_next;

  always @(*) begin
    out_r_next     = out_r_reg;
    out_b_next     = out_b_reg;
    out_perm_next  = out_perm_reg;
    out_sigma_next = out_sigma_reg;
    out_nss_next   = out_nss_reg;
    out_side_next  = out_side_reg;
    if (phase_reg == 2'd0) begin
      out_r_next     = r_next;
      out_b_next     = b_next;
      out_perm_next  = {perm[3], perm[2], perm[1], perm[0]};
      out_sigma_next = step_sigma[4];
      out_nss_next   = step_nss[4];
      out_side_next  = step_side[4];
    end
  end

  always @(posedge clk) begin
    out_r_reg     <= out_r_next;
    out_b_reg     <= out_b_next;
    out_perm_reg  <= out_perm_next;
    out_sigma_reg <= out_sigma_next;
    out_nss_reg   <= out_nss_next;
    out_side_reg  <= out_side_next;
  end

  // OUTPUT TIMING
  reg  [VALID_FRAMES-1:0] valid_chain_reg;
  reg  [VALID_FRAMES-1:0] valid_chain_next;
  reg                     out_pend_reg;
  reg                     out_pend_next;
  reg  [             1:0] out_count_reg;
  reg  [             1:0] out_count_next;
  wire                    out_fire = out_pend_reg && (out_count_reg == 2'd0);

  always @(*) begin
    valid_chain_next = valid_chain_reg;
    if (phase_reg == LAUNCH_PHASE) valid_chain_next = {valid_chain_reg[VALID_FRAMES-2:0], launch};
    out_pend_next  = out_pend_reg && !out_fire;
    out_count_next = out_count_reg - {1'b0, out_pend_reg && !out_fire};
    if (phase_reg == 2'd0) begin
      out_pend_next  = valid_chain_reg[VALID_FRAMES-1];
      out_count_next = step_side[4][SIDE_W-1-:2];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_chain_reg <= {VALID_FRAMES{1'b0}};
      out_pend_reg    <= 1'b0;
      out_count_reg   <= 2'd0;
    end else begin
      valid_chain_reg <= valid_chain_next;
      out_pend_reg    <= out_pend_next;
      out_count_reg   <= out_count_next;
    end
  end

  assign out_valid_o = out_fire;
  assign out_r_o = out_r_reg;
  assign out_b_o = out_b_reg;
  assign out_perm_o = out_perm_reg;
  assign out_sigma_o = out_sigma_reg;
  assign out_nss_m1_o = out_nss_reg;
  assign {out_clamp_o, out_exp_o, out_last_o, out_real_o, out_bank_o, out_tone_o} =
      out_side_reg[SIDE_W-3:0];

  wire unused_side_count = ^out_side_reg[SIDE_W-1-:2];

endmodule
