// Sorted QR of one channel tone by CORDIC Givens steps, one tone every four cycles.
`include "hl_defs.vh"

module hl_qrd_core #(
    parameter MAX_STREAMS = 4,
    parameter MAX_RX      = 4
) (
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
    input  wire [`HL_NSHIFT_W-1:0] in_nshift_i,
    input  wire [ `HL_SIGMA_W-1:0] in_sn_i,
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
    output wire [`HL_NSHIFT_W-1:0] out_nshift_o,
    output wire [ `HL_SIGMA_W-1:0] out_sn_o,
    output wire [   `HL_EXP_W-1:0] out_exp_o,
    output wire                    out_clamp_o,
    output wire [             1:0] out_nss_m1_o
);

  localparam QW = `HL_QR_W;
  localparam CW = 2 * QW;
  localparam ITER = `HL_QR_ITER;
  localparam NW = `HL_NORM_W;
  localparam SW = `HL_SAMPLE_W;
  localparam H_SHIFT = 7;  // Q1.15 sample to working format
  localparam SIGMA_W = `HL_SIGMA_W;
  localparam STEP_FRAMES = 20;  // 80 cycles per column step
  localparam VALID_FRAMES = 81;  // launch to output assembly
  localparam [1:0] LAUNCH_PHASE = 2'd1;  // step 0 then starts on phase 0
  localparam [QW-1:0] ONE = {{(QW - `HL_QR_F - 1) {1'b0}}, 1'b1, {`HL_QR_F{1'b0}}};

  // side bundle: tone, bank, real, last, exp, clamp, noise shift, sn, output countdown
  localparam SIDE_W = `HL_TONE_W + 1 + 1 + 1 + `HL_EXP_W + 1 + `HL_NSHIFT_W + SIGMA_W + 2;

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
        countdown,
        in_sn_i,
        in_nshift_i,
        in_clamp_i,
        in_exp_i,
        in_last_i,
        in_real_i,
        in_bank_i,
        in_tone_i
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
  // Rows 0 to 3 enter with MAX_STREAMS columns and MAX_RX lanes of B. H rows at or above MAX_RX
  // are zero but still enter, because a Givens step against a zero row changes both rows.
  // Only the H entries of the build are registered, the identity and the zeros are constants.
  localparam NB = MAX_RX;
  localparam ROW_W = (MAX_STREAMS + NB) * CW;
  localparam FIRST_W = 4 * ROW_W;
  localparam LIVE_W = MAX_RX * MAX_STREAMS * CW;
  wire [ LIVE_W-1:0] first_live;
  wire [ LIVE_W-1:0] step0_live;
  wire [FIRST_W-1:0] step0_rows;
  wire [SIGMA_W-1:0] step0_sigma;
  wire [        1:0] step0_nss;
  wire [ SIDE_W-1:0] step0_side;

  genvar r, c, k, m, n, u;
  generate
    for (r = 0; r < 4; r = r + 1) begin : g_row
      for (c = 0; c < MAX_STREAMS; c = c + 1) begin : g_col
        if (r < MAX_RX) begin : g_h
          wire [SW-1:0] h_re = hold_h_reg[(4*c+r)*2*SW+:SW];
          wire [SW-1:0] h_im = hold_h_reg[(4*c+r)*2*SW+SW+:SW];
          assign first_live[(MAX_STREAMS*r+c)*CW+:QW] = {
            {(QW - SW - H_SHIFT) {h_re[SW-1]}}, h_re, {H_SHIFT{1'b0}}
          };
          assign first_live[(MAX_STREAMS*r+c)*CW+QW+:QW] = {
            {(QW - SW - H_SHIFT) {h_im[SW-1]}}, h_im, {H_SHIFT{1'b0}}
          };
          assign step0_rows[r*ROW_W+c*CW+:CW] = step0_live[(MAX_STREAMS*r+c)*CW+:CW];
        end else begin : g_zero
          assign step0_rows[r*ROW_W+c*CW+:CW] = {CW{1'b0}};
        end
      end
      for (c = 0; c < NB; c = c + 1) begin : g_lane
        assign step0_rows[r*ROW_W+(MAX_STREAMS+c)*CW+:CW] =
            (r == c) ? {{QW{1'b0}}, ONE} : {CW{1'b0}};
      end
    end
  endgenerate

  hl_qrd_fdelay #(
      .WIDTH (LIVE_W + SIGMA_W + 2 + SIDE_W),
      .FRAMES(1)
  ) u_launch (
      .clk   (clk),
      .rst_n (rst_n),
      .load_i(phase_reg == LAUNCH_PHASE),
      .data_i({hold_side_reg, hold_nss_reg, hold_sigma_reg, first_live}),
      .data_o({step0_side, step0_nss, step0_sigma, step0_live})
  );

  // INITIAL NORMS
  // sq(h << 7) is h * h >> 2 and sq(sigma << 6) is sigma * sigma >> 4, taken on the narrow codes.
  // Term t of a column is part t % 2 of row t / 2, and term 8 is sigma.
  localparam PW = 2 * SW;
  localparam SPW = 2 * SIGMA_W;
  localparam H_SQ_SHIFT = 2;
  localparam SIGMA_SQ_SHIFT = 4;
  reg [SPW-1:0] sigma_square_reg;
  reg [SPW-1:0] sigma_square_next;
  wire [NW-1:0] sigma_term = {
    {(NW - SPW + SIGMA_SQ_SHIFT) {1'b0}}, sigma_square_reg[SPW-1:SIGMA_SQ_SHIFT]
  };
  wire [MAX_STREAMS*NW-1:0] norm_all;
  reg [MAX_STREAMS*NW-1:0] norm_reg;
  reg [MAX_STREAMS*NW-1:0] norm_next;

  always @(*) begin
    sigma_square_next = hold_sigma_reg * hold_sigma_reg;
    norm_next = norm_all;
  end

  always @(posedge clk) begin
    sigma_square_reg <= sigma_square_next;
    norm_reg <= norm_next;
  end

  wire unused_sigma_square = ^sigma_square_reg[SIGMA_SQ_SHIFT-1:0];

  generate
    for (c = 0; c < MAX_STREAMS; c = c + 1) begin : g_norm
      reg [PW-1:0] square_reg[0:2*MAX_RX-1];
      reg [PW-1:0] square_next[0:2*MAX_RX-1];
      reg [NW-1:0] group_reg[0:2];
      reg [NW-1:0] group_next[0:2];
      reg [NW-1:0] term[0:8];
      reg signed [SW-1:0] sample;
      integer t;

      always @(*) begin
        for (t = 0; t < 2 * MAX_RX; t = t + 1) begin
          sample = hold_h_reg[(8*c+t)*SW+:SW];
          square_next[t] = sample * sample;
        end
      end

      always @(*) begin
        for (t = 0; t < 8; t = t + 1) begin
          if (t < 2 * MAX_RX)
            term[t] = {{(NW - PW + H_SQ_SHIFT) {1'b0}}, square_reg[t][PW-1:H_SQ_SHIFT]};
          else term[t] = {NW{1'b0}};
        end
        term[8] = sigma_term;
        group_next[0] = term[0] + term[1] + term[2];
        group_next[1] = term[3] + term[4] + term[5];
        group_next[2] = term[6] + term[7] + term[8];
      end

      always @(posedge clk) begin
        for (t = 0; t < 2 * MAX_RX; t = t + 1) square_reg[t] <= square_next[t];
        for (t = 0; t < 3; t = t + 1) group_reg[t] <= group_next[t];
      end

      assign norm_all[c*NW+:NW] = group_reg[0] + group_reg[1] + group_reg[2];

      wire unused_square = ^square_reg[0][H_SQ_SHIFT-1:0];
    end
  endgenerate

  // COLUMN STEPS
  // Unit u of Givens step m of column step k is built where its pairs are not all known zeros.
  // This must match the known zeros of hl_qrd_step.
  function integer givens_live;
    input integer step;
    input integer stage;
    input integer unit;
    integer live_b;
    begin
      live_b = (NB < step + 2 + stage) ? NB : step + 2 + stage;
      givens_live = (2 * unit < MAX_STREAMS - 1 - step + live_b) ? 1 : 0;
    end
  endfunction

  // Step k delivers row k of R and B; its results wait until the last step of a full build
  // would end, so the latency does not depend on MAX_STREAMS.
  localparam TAIL_FRAMES = (4 - MAX_STREAMS) * STEP_FRAMES;
  localparam [7:0] FIRST_COLS = 8'b11_10_01_00;

  wire [      1:0] perm     [0:3];
  wire [      5:0] late_cols[0:3];  // column of each rrow slot, two bits per slot
  wire [   QW-1:0] late_diag[0:3];
  wire [ 3*CW-1:0] late_rrow[0:3];
  wire [NB*CW-1:0] late_brow[0:3];

  generate
    for (k = 0; k < MAX_STREAMS; k = k + 1) begin : g_step
      localparam NA = MAX_STREAMS - k;
      localparam NO = (NA > 1) ? NA - 1 : 1;  // slots of the outgoing buses
      localparam DONE_W = 2 + 2 * NO + QW + NO * CW + NB * CW;
      localparam NE = NA - 1 + NB;  // rotated entries of a row
      localparam UNITS = (2 * NE + 3) / 4;  // rotation units per Givens step
      localparam PHASE_UNITS = (k == 0) ? NA : NE;
      wire [  4*(NA+NB)*CW-1:0] rows_in;
      wire [         NA*NW-1:0] norms_in;
      wire [          NA*2-1:0] cols_in;
      wire [       SIGMA_W-1:0] sigma_in;
      wire [               1:0] nss_in;
      wire [        SIDE_W-1:0] side_in;
      wire [4*(NA-1+NB)*CW-1:0] rows_out;
      wire [         NO*NW-1:0] norms_out;
      wire [          NO*2-1:0] cols_out;
      wire [       SIGMA_W-1:0] sigma_out;
      wire [               1:0] nss_out;
      wire [        SIDE_W-1:0] side_out;
      wire [               1:0] pivot;
      wire [            QW-1:0] diag;
      wire [         NO*CW-1:0] rrow;
      wire [         NB*CW-1:0] brow;
      wire [        DONE_W-1:0] done;
      wire [          NO*2-1:0] done_cols;
      wire [         NO*CW-1:0] done_rrow;

      wire [            QW-1:0] phase_vec_x;
      wire [            QW-1:0] phase_vec_y;
      wire [            QW-1:0] phase_vec_result;
      wire                      phase_vec_flip;
      wire [          ITER-1:0] phase_vec_dir;
      wire                      phase_rot_flip;
      wire [          ITER-1:0] phase_rot_dir;
      wire [PHASE_UNITS*CW-1:0] phase_rot_operand;  // u low, v high per unit
      wire [PHASE_UNITS*CW-1:0] phase_rot_result;
      wire [            QW-1:0] givens_vec_x;
      wire [            QW-1:0] givens_vec_y;
      wire [            QW-1:0] givens_vec_result;
      wire                      givens_vec_flip;
      wire [          ITER-1:0] givens_vec_dir;
      wire [               3:0] givens_rot_flip;
      wire [        4*ITER-1:0] givens_rot_dir;
      wire [      UNITS*QW-1:0] givens_first_u;
      wire [      UNITS*QW-1:0] givens_last_u;
      wire [    4*UNITS*QW-1:0] givens_rot_v;
      wire [    4*UNITS*QW-1:0] givens_result_v;

      if (k == 0) begin : g_first
        assign rows_in  = step0_rows;
        assign norms_in = norm_reg;
        assign cols_in  = FIRST_COLS[NA*2-1:0];
        assign sigma_in = step0_sigma;
        assign nss_in   = step0_nss;
        assign side_in  = step0_side;
      end else begin : g_later
        assign rows_in  = g_step[k-1].rows_out;
        assign norms_in = g_step[k-1].norms_out;
        assign cols_in  = g_step[k-1].cols_out;
        assign sigma_in = g_step[k-1].sigma_out;
        assign nss_in   = g_step[k-1].nss_out;
        assign side_in  = g_step[k-1].side_out;
      end

      // A step module per step value lets the layout place each step as a block.
      if (k == 0) begin : g_col
        hl_qrd_step0 #(
            .MAX_STREAMS(MAX_STREAMS),
            .MAX_RX     (MAX_RX)
        ) u_step (
            .clk              (clk),
            .rst_n            (rst_n),
            .phase_i          (phase_reg),
            .rows_i           (rows_in),
            .norms_i          (norms_in),
            .cols_i           (cols_in),
            .sigma_i          (sigma_in),
            .nss_m1_i         (nss_in),
            .side_i           (side_in),
            .rows_o           (rows_out),
            .norms_o          (norms_out),
            .cols_o           (cols_out),
            .pivot_o          (pivot),
            .sigma_o          (sigma_out),
            .nss_m1_o         (nss_out),
            .side_o           (side_out),
            .diag_o           (diag),
            .rrow_o           (rrow),
            .brow_o           (brow),
            .phase_vec_x_o    (phase_vec_x),
            .phase_vec_y_o    (phase_vec_y),
            .phase_vec_x_i    (phase_vec_result),
            .phase_vec_flip_i (phase_vec_flip),
            .phase_vec_dir_i  (phase_vec_dir),
            .phase_rot_flip_o (phase_rot_flip),
            .phase_rot_dir_o  (phase_rot_dir),
            .phase_rot_o      (phase_rot_operand),
            .phase_rot_i      (phase_rot_result),
            .givens_vec_x_o   (givens_vec_x),
            .givens_vec_y_o   (givens_vec_y),
            .givens_vec_x_i   (givens_vec_result),
            .givens_vec_flip_i(givens_vec_flip),
            .givens_vec_dir_i (givens_vec_dir),
            .givens_rot_flip_o(givens_rot_flip),
            .givens_rot_dir_o (givens_rot_dir),
            .givens_rot_u_o   (givens_first_u),
            .givens_rot_v_o   (givens_rot_v),
            .givens_rot_u_i   (givens_last_u),
            .givens_rot_v_i   (givens_result_v)
        );
      end else if (k == 1) begin : g_col
        hl_qrd_step1 #(
            .MAX_STREAMS(MAX_STREAMS),
            .MAX_RX     (MAX_RX)
        ) u_step (
            .clk              (clk),
            .rst_n            (rst_n),
            .phase_i          (phase_reg),
            .rows_i           (rows_in),
            .norms_i          (norms_in),
            .cols_i           (cols_in),
            .sigma_i          (sigma_in),
            .nss_m1_i         (nss_in),
            .side_i           (side_in),
            .rows_o           (rows_out),
            .norms_o          (norms_out),
            .cols_o           (cols_out),
            .pivot_o          (pivot),
            .sigma_o          (sigma_out),
            .nss_m1_o         (nss_out),
            .side_o           (side_out),
            .diag_o           (diag),
            .rrow_o           (rrow),
            .brow_o           (brow),
            .phase_vec_x_o    (phase_vec_x),
            .phase_vec_y_o    (phase_vec_y),
            .phase_vec_x_i    (phase_vec_result),
            .phase_vec_flip_i (phase_vec_flip),
            .phase_vec_dir_i  (phase_vec_dir),
            .phase_rot_flip_o (phase_rot_flip),
            .phase_rot_dir_o  (phase_rot_dir),
            .phase_rot_o      (phase_rot_operand),
            .phase_rot_i      (phase_rot_result),
            .givens_vec_x_o   (givens_vec_x),
            .givens_vec_y_o   (givens_vec_y),
            .givens_vec_x_i   (givens_vec_result),
            .givens_vec_flip_i(givens_vec_flip),
            .givens_vec_dir_i (givens_vec_dir),
            .givens_rot_flip_o(givens_rot_flip),
            .givens_rot_dir_o (givens_rot_dir),
            .givens_rot_u_o   (givens_first_u),
            .givens_rot_v_o   (givens_rot_v),
            .givens_rot_u_i   (givens_last_u),
            .givens_rot_v_i   (givens_result_v)
        );
      end else if (k == 2) begin : g_col
        hl_qrd_step2 #(
            .MAX_STREAMS(MAX_STREAMS),
            .MAX_RX     (MAX_RX)
        ) u_step (
            .clk              (clk),
            .rst_n            (rst_n),
            .phase_i          (phase_reg),
            .rows_i           (rows_in),
            .norms_i          (norms_in),
            .cols_i           (cols_in),
            .sigma_i          (sigma_in),
            .nss_m1_i         (nss_in),
            .side_i           (side_in),
            .rows_o           (rows_out),
            .norms_o          (norms_out),
            .cols_o           (cols_out),
            .pivot_o          (pivot),
            .sigma_o          (sigma_out),
            .nss_m1_o         (nss_out),
            .side_o           (side_out),
            .diag_o           (diag),
            .rrow_o           (rrow),
            .brow_o           (brow),
            .phase_vec_x_o    (phase_vec_x),
            .phase_vec_y_o    (phase_vec_y),
            .phase_vec_x_i    (phase_vec_result),
            .phase_vec_flip_i (phase_vec_flip),
            .phase_vec_dir_i  (phase_vec_dir),
            .phase_rot_flip_o (phase_rot_flip),
            .phase_rot_dir_o  (phase_rot_dir),
            .phase_rot_o      (phase_rot_operand),
            .phase_rot_i      (phase_rot_result),
            .givens_vec_x_o   (givens_vec_x),
            .givens_vec_y_o   (givens_vec_y),
            .givens_vec_x_i   (givens_vec_result),
            .givens_vec_flip_i(givens_vec_flip),
            .givens_vec_dir_i (givens_vec_dir),
            .givens_rot_flip_o(givens_rot_flip),
            .givens_rot_dir_o (givens_rot_dir),
            .givens_rot_u_o   (givens_first_u),
            .givens_rot_v_o   (givens_rot_v),
            .givens_rot_u_i   (givens_last_u),
            .givens_rot_v_i   (givens_result_v)
        );
      end else begin : g_col
        hl_qrd_step3 #(
            .MAX_STREAMS(MAX_STREAMS),
            .MAX_RX     (MAX_RX)
        ) u_step (
            .clk              (clk),
            .rst_n            (rst_n),
            .phase_i          (phase_reg),
            .rows_i           (rows_in),
            .norms_i          (norms_in),
            .cols_i           (cols_in),
            .sigma_i          (sigma_in),
            .nss_m1_i         (nss_in),
            .side_i           (side_in),
            .rows_o           (rows_out),
            .norms_o          (norms_out),
            .cols_o           (cols_out),
            .pivot_o          (pivot),
            .sigma_o          (sigma_out),
            .nss_m1_o         (nss_out),
            .side_o           (side_out),
            .diag_o           (diag),
            .rrow_o           (rrow),
            .brow_o           (brow),
            .phase_vec_x_o    (phase_vec_x),
            .phase_vec_y_o    (phase_vec_y),
            .phase_vec_x_i    (phase_vec_result),
            .phase_vec_flip_i (phase_vec_flip),
            .phase_vec_dir_i  (phase_vec_dir),
            .phase_rot_flip_o (phase_rot_flip),
            .phase_rot_dir_o  (phase_rot_dir),
            .phase_rot_o      (phase_rot_operand),
            .phase_rot_i      (phase_rot_result),
            .givens_vec_x_o   (givens_vec_x),
            .givens_vec_y_o   (givens_vec_y),
            .givens_vec_x_i   (givens_vec_result),
            .givens_vec_flip_i(givens_vec_flip),
            .givens_vec_dir_i (givens_vec_dir),
            .givens_rot_flip_o(givens_rot_flip),
            .givens_rot_dir_o (givens_rot_dir),
            .givens_rot_u_o   (givens_first_u),
            .givens_rot_v_o   (givens_rot_v),
            .givens_rot_u_i   (givens_last_u),
            .givens_rot_v_i   (givens_result_v)
        );
      end

      // CORDIC UNITS
      hl_cordic_vec u_phase_vec (
          .clk   (clk),
          .x_i   (phase_vec_x),
          .y_i   (phase_vec_y),
          .x_o   (phase_vec_result),
          .flip_o(phase_vec_flip),
          .dir_o (phase_vec_dir)
      );

      for (n = 0; n < PHASE_UNITS; n = n + 1) begin : g_phase_rot
        hl_cordic_rot u_rot (
            .clk   (clk),
            .u_i   (phase_rot_operand[n*CW+:QW]),
            .v_i   (phase_rot_operand[n*CW+QW+:QW]),
            .flip_i(phase_rot_flip),
            .dir_i (phase_rot_dir),
            .u_o   (phase_rot_result[n*CW+:QW]),
            .v_o   (phase_rot_result[n*CW+QW+:QW])
        );
      end

      hl_cordic_vec u_givens_vec (
          .clk   (clk),
          .x_i   (givens_vec_x),
          .y_i   (givens_vec_y),
          .x_o   (givens_vec_result),
          .flip_o(givens_vec_flip),
          .dir_o (givens_vec_dir)
      );

      // Unit u of Givens step m > 0 continues the row k result of unit u of step m - 1.
      wire [QW-1:0] givens_u[0:4*UNITS-1];  // zero where no unit is built

      for (m = 0; m < 4; m = m + 1) begin : g_givens
        for (u = 0; u < UNITS; u = u + 1) begin : g_unit
          localparam ROT = m * UNITS + u;
          if (givens_live(k, m, u) != 0) begin : g_live
            wire [QW-1:0] operand_u;
            if (m == 0) begin : g_first
              assign operand_u = givens_first_u[u*QW+:QW];
            end else begin : g_chain
              assign operand_u = givens_u[ROT-UNITS];
            end

            hl_cordic_rot u_rot (
                .clk   (clk),
                .u_i   (operand_u),
                .v_i   (givens_rot_v[ROT*QW+:QW]),
                .flip_i(givens_rot_flip[m]),
                .dir_i (givens_rot_dir[m*ITER+:ITER]),
                .u_o   (givens_u[ROT]),
                .v_o   (givens_result_v[ROT*QW+:QW])
            );
          end else begin : g_none
            assign givens_u[ROT] = {QW{1'b0}};
            assign givens_result_v[ROT*QW+:QW] = {QW{1'b0}};
            wire unused_rot_v = ^givens_rot_v[ROT*QW+:QW];
            if (m == 0) begin : g_first
              wire unused_first_u = ^givens_first_u[u*QW+:QW];
            end
          end
        end
      end

      for (u = 0; u < UNITS; u = u + 1) begin : g_last
        assign givens_last_u[u*QW+:QW] = givens_u[3*UNITS+u];
      end

      // FINISHED ROW
      if (k < 3) begin : g_wait
        hl_qrd_fdelay #(
            .WIDTH (DONE_W),
            .FRAMES((3 - k) * STEP_FRAMES)
        ) u_done (
            .clk   (clk),
            .rst_n (rst_n),
            .load_i(phase_reg == 2'd0),
            .data_i({pivot, cols_out, diag, rrow, brow}),
            .data_o(done)
        );
      end else begin : g_now
        assign done = {pivot, cols_out, diag, rrow, brow};
      end

      assign {perm[k], done_cols, late_diag[k], done_rrow, late_brow[k]} = done;
      assign late_cols[k] = {{(6 - 2 * NO) {1'b0}}, done_cols};
      assign late_rrow[k] = {{((3 - NO) * CW) {1'b0}}, done_rrow};
    end

    for (k = MAX_STREAMS; k < 4; k = k + 1) begin : g_absent
      assign perm[k]      = 2'd0;
      assign late_cols[k] = 6'd0;
      assign late_diag[k] = {QW{1'b0}};
      assign late_rrow[k] = {(3 * CW) {1'b0}};
      assign late_brow[k] = {(NB * CW) {1'b0}};
    end
  endgenerate

  // Rows past the last step are the zeroed sigma rows.
  wire unused_tail = ^{g_step[MAX_STREAMS-1].rows_out, g_step[MAX_STREAMS-1].norms_out};

  // SIDE DATA
  wire [SIGMA_W-1:0] late_sigma;
  wire [1:0] late_nss;
  wire [SIDE_W-1:0] late_side;

  generate
    if (TAIL_FRAMES > 0) begin : g_tail
      hl_qrd_fdelay #(
          .WIDTH (SIGMA_W + 2 + SIDE_W),
          .FRAMES(TAIL_FRAMES)
      ) u_tail (
          .clk(clk),
          .rst_n(rst_n),
          .load_i(phase_reg == 2'd0),
          .data_i({
            g_step[MAX_STREAMS-1].sigma_out,
            g_step[MAX_STREAMS-1].nss_out,
            g_step[MAX_STREAMS-1].side_out
          }),
          .data_o({late_sigma, late_nss, late_side})
      );
    end else begin : g_no_tail
      assign late_sigma = g_step[MAX_STREAMS-1].sigma_out;
      assign late_nss   = g_step[MAX_STREAMS-1].nss_out;
      assign late_side  = g_step[MAX_STREAMS-1].side_out;
    end
  endgenerate

  // OUTPUT ASSEMBLY
  // Off-diagonal entry (i, j) is the entry of row i whose column is perm[j]; the row before
  // the last has a single entry left.
  reg [`HL_QR_MAT_W-1:0] r_matrix;
  reg [`HL_QR_MAT_W-1:0] b_matrix;
  integer i, j, e;
  always @(*) begin
    r_matrix = {`HL_QR_MAT_W{1'b0}};
    b_matrix = {`HL_QR_MAT_W{1'b0}};
    for (i = 0; i < MAX_STREAMS; i = i + 1) begin
      r_matrix[5*i*CW+:QW]    = late_diag[i];
      b_matrix[4*i*CW+:NB*CW] = late_brow[i];
    end
    for (i = 0; i + 2 < MAX_STREAMS; i = i + 1) begin
      for (j = i + 1; j < MAX_STREAMS; j = j + 1) begin
        for (e = 0; e + i + 1 < MAX_STREAMS; e = e + 1) begin
          if (late_cols[i][2*e+:2] == perm[j]) r_matrix[(4*i+j)*CW+:CW] = late_rrow[i][e*CW+:CW];
        end
      end
    end
    r_matrix[(5*MAX_STREAMS-9)*CW+:CW] = late_rrow[MAX_STREAMS-2][0+:CW];
  end

  wire unused_late = ^{late_cols[MAX_STREAMS-2], late_cols[MAX_STREAMS-1], late_rrow[MAX_STREAMS-1]};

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
      out_r_next     = r_matrix;
      out_b_next     = b_matrix;
      out_perm_next  = {perm[3], perm[2], perm[1], perm[0]};
      out_sigma_next = late_sigma;
      out_nss_next   = late_nss;
      out_side_next  = late_side;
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
      out_count_next = late_side[SIDE_W-1-:2];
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
  assign {out_sn_o, out_nshift_o, out_clamp_o, out_exp_o} = out_side_reg[SIDE_W-3:`HL_TONE_W+3];
  assign {out_last_o, out_real_o, out_bank_o, out_tone_o} = out_side_reg[`HL_TONE_W+2:0];

  wire unused_side_count = ^out_side_reg[SIDE_W-1-:2];

endmodule
