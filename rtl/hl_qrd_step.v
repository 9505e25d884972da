// One column step of the sorted QR: pivot choice, phase steps, Givens chain and norm update.
`include "hl_defs.vh"

module hl_qrd_step #(
    parameter STEP        = 0,
    parameter SIDE_W      = 1,
    parameter MAX_STREAMS = 4,
    parameter MAX_RX      = 4
) (
    input  wire                                                                  clk,
    input  wire                                                                  rst_n,
    input  wire [                                                           1:0] phase_i,
    input  wire [                    4*(MAX_STREAMS-STEP+MAX_RX)*2*`HL_QR_W-1:0] rows_i,
    input  wire [                             (MAX_STREAMS-STEP)*`HL_NORM_W-1:0] norms_i,
    input  wire [                                      (MAX_STREAMS-STEP)*2-1:0] cols_i,
    input  wire [                                               `HL_SIGMA_W-1:0] sigma_i,
    input  wire [                                                           1:0] nss_m1_i,
    input  wire [                                                    SIDE_W-1:0] side_i,
    output wire [                  4*(MAX_STREAMS-1-STEP+MAX_RX)*2*`HL_QR_W-1:0] rows_o,
    output wire [((STEP+1<MAX_STREAMS)?(MAX_STREAMS-1-STEP) : 1)*`HL_NORM_W-1:0] norms_o,
    output wire [         ((STEP+1<MAX_STREAMS)?(MAX_STREAMS-1-STEP) : 1)*2-1:0] cols_o,
    output wire [                                                           1:0] pivot_o,
    output wire [                                               `HL_SIGMA_W-1:0] sigma_o,
    output wire [                                                           1:0] nss_m1_o,
    output wire [                                                    SIDE_W-1:0] side_o,
    output wire [                                                  `HL_QR_W-1:0] diag_o,
    output wire [((STEP+1<MAX_STREAMS)?(MAX_STREAMS-1-STEP) : 1)*2*`HL_QR_W-1:0] rrow_o,
    output wire [                                         MAX_RX*2*`HL_QR_W-1:0] brow_o,
    output wire [                                                  `HL_QR_W-1:0] phase_vec_x_o,
    output wire [                                                  `HL_QR_W-1:0] phase_vec_y_o,
    input  wire [                                                  `HL_QR_W-1:0] phase_vec_x_i,
    input  wire                                                                  phase_vec_flip_i,
    input  wire [                                               `HL_QR_ITER-1:0] phase_vec_dir_i,
    output wire                                                                  phase_rot_flip_o,
    output wire [                                               `HL_QR_ITER-1:0] phase_rot_dir_o,
    output wire [     2*(MAX_STREAMS-1-STEP+((STEP>0)?MAX_RX : 1))*`HL_QR_W-1:0] phase_rot_o,
    input  wire [     2*(MAX_STREAMS-1-STEP+((STEP>0)?MAX_RX : 1))*`HL_QR_W-1:0] phase_rot_i,
    output wire [                                                  `HL_QR_W-1:0] givens_vec_x_o,
    output wire [                                                  `HL_QR_W-1:0] givens_vec_y_o,
    input  wire [                                                  `HL_QR_W-1:0] givens_vec_x_i,
    input  wire                                                                  givens_vec_flip_i,
    input  wire [                                               `HL_QR_ITER-1:0] givens_vec_dir_i,
    output wire [                                                           3:0] givens_rot_flip_o,
    output wire [                                             4*`HL_QR_ITER-1:0] givens_rot_dir_o,
    output wire [            ((2*(MAX_STREAMS-1-STEP+MAX_RX)+3)/4)*`HL_QR_W-1:0] givens_rot_u_o,
    output wire [          4*((2*(MAX_STREAMS-1-STEP+MAX_RX)+3)/4)*`HL_QR_W-1:0] givens_rot_v_o,
    input  wire [            ((2*(MAX_STREAMS-1-STEP+MAX_RX)+3)/4)*`HL_QR_W-1:0] givens_rot_u_i,
    input  wire [          4*((2*(MAX_STREAMS-1-STEP+MAX_RX)+3)/4)*`HL_QR_W-1:0] givens_rot_v_i
);

  // Every tone enters at local time 0 on phase 0 and leaves at local time 80, also phase 0.
  // Inputs are sampled in the entry cycle only; outputs hold a window that contains cycle 80.
  localparam QW = `HL_QR_W;
  localparam CW = 2 * QW;
  localparam NW = `HL_NORM_W;
  localparam ITER = `HL_QR_ITER;
  localparam NA = MAX_STREAMS - STEP;  // column slots at entry, pivot first after the reorder
  localparam NR = NA - 1;  // column slots left after this step
  localparam NB = MAX_RX;  // B entries of a row, one per receive chain
  localparam NE = NR + NB;  // rotated entries of a row
  localparam OROW_W = NE * CW;
  localparam UNITS = (2 * NE + 3) / 4;  // rotation units per Givens step
  localparam PB_W = QW + NE * CW;  // phase result: real pivot entry, then rotated entries

  // Givens step m starts at local time 18 + 13m, so the four of a tone use one vectoring unit.
  localparam integer GIVENS_START = 2;
  localparam [1:0] GIVENS_PHASE = 2'd2;

  // KNOWN ZEROS
  // Before Givens step m, row k holds B columns 0 to k + m only and its partner no more than
  // 0 to k + m + 1, so a pair in a higher column is zero on both sides. Such entries are not
  // stored and a rotation unit whose pairs are all zero is not built.
  function integer out_b;  // live B columns of the row leaving Givens step m, a prefix
    input integer m;
    out_b = (NB < STEP + 2 + m) ? NB : STEP + 2 + m;
  endfunction

  // PIVOT AND PHASE STEPS
  wire [  PB_W-1:0] row_k_late;
  wire [3*PB_W-1:0] partner_bus;
  wire [  PB_W-1:0] partner     [0:2];
  wire [ NA*NW-1:0] pv_norms;
  wire [  NA*2-1:0] pv_cols;

  hl_qrd_phase #(
      .STEP       (STEP),
      .MAX_STREAMS(MAX_STREAMS),
      .MAX_RX     (MAX_RX)
  ) u_phase (
      .clk       (clk),
      .rst_n     (rst_n),
      .phase_i   (phase_i),
      .rows_i    (rows_i),
      .norms_i   (norms_i),
      .cols_i    (cols_i),
      .nss_m1_i  (nss_m1_i),
      .row_k_o   (row_k_late),
      .partner_o (partner_bus),
      .norms_o   (pv_norms),
      .cols_o    (pv_cols),
      .vec_x_o   (phase_vec_x_o),
      .vec_y_o   (phase_vec_y_o),
      .vec_x_i   (phase_vec_x_i),
      .vec_flip_i(phase_vec_flip_i),
      .vec_dir_i (phase_vec_dir_i),
      .rot_flip_o(phase_rot_flip_o),
      .rot_dir_o (phase_rot_dir_o),
      .rot_o     (phase_rot_o),
      .rot_i     (phase_rot_i)
  );

  assign partner[0] = partner_bus[0+:PB_W];
  assign partner[1] = partner_bus[PB_W+:PB_W];
  assign partner[2] = partner_bus[2*PB_W+:PB_W];

  genvar s, j, e;

  // SIGMA
  wire [`HL_SIGMA_W-1:0] sigma_mid;

  hl_qrd_fdelay #(
      .WIDTH (`HL_SIGMA_W),
      .FRAMES(15)
  ) u_sigma_mid (
      .clk   (clk),
      .rst_n (rst_n),
      .load_i(phase_i == 2'd0),
      .data_i(sigma_i),
      .data_o(sigma_mid)
  );

  hl_qrd_fdelay #(
      .WIDTH (`HL_SIGMA_W),
      .FRAMES(5)
  ) u_sigma_out (
      .clk   (clk),
      .rst_n (rst_n),
      .load_i(phase_i == 2'd0),
      .data_i(sigma_mid),
      .data_o(sigma_o)
  );

  // GIVENS VECTORING
  // One unit serves the four Givens steps of a tone, step m on phase 2 + m.
  localparam SIGMA_SHIFT = 6;
  wire [QW-1:0] sigma_row = {
    {(QW - `HL_SIGMA_W - SIGMA_SHIFT) {1'b0}}, sigma_mid, {SIGMA_SHIFT{1'b0}}
  };
  wire [QW-1:0] givens_x;
  wire givens_flip;
  wire [ITER-1:0] givens_dir;
  reg [QW-1:0] givens_a;
  reg [QW-1:0] givens_b;
  reg [QW-1:0] feedback_reg;
  reg [QW-1:0] feedback_next;

  always @(*) begin
    case (phase_i - GIVENS_PHASE)
      2'd0: begin
        givens_a = row_k_late[0+:QW];
        givens_b = partner[0][0+:QW];
      end
      2'd1: begin
        givens_a = feedback_reg;
        givens_b = partner[1][0+:QW];
      end
      2'd2: begin
        givens_a = feedback_reg;
        givens_b = partner[2][0+:QW];
      end
      default: begin
        givens_a = feedback_reg;
        givens_b = sigma_row;
      end
    endcase
  end

  assign givens_vec_x_o = givens_a;
  assign givens_vec_y_o = givens_b;
  assign givens_x = givens_vec_x_i;
  assign givens_flip = givens_vec_flip_i;
  assign givens_dir = givens_vec_dir_i;

  always @(*) begin
    feedback_next = givens_x;
  end

  always @(posedge clk) begin
    feedback_reg <= feedback_next;
  end

  // DIRECTION HOLD
  // Bank m keeps the directions of Givens step m for the four cycles its rotations need them.
  reg  [   3:0] flip_bank_reg;
  reg  [   3:0] flip_bank_next;
  reg  [ITER-1:0] dir_bank_reg [0:3];
  reg  [ITER-1:0] dir_bank_next[0:3];
  genvar m, i;
  generate
    for (m = 0; m < 4; m = m + 1) begin : g_bank
      localparam integer FLIP_SUM = GIVENS_START + m;
      localparam [1:0] FLIP_PHASE = FLIP_SUM[1:0];
      always @(*) begin
        flip_bank_next[m] = (phase_i == FLIP_PHASE) ? givens_flip : flip_bank_reg[m];
      end
      for (i = 0; i < ITER; i = i + 1) begin : g_bit
        localparam integer LOAD_SUM = GIVENS_START + m + (i + 1) / 2;
        localparam [1:0] LOAD_PHASE = LOAD_SUM[1:0];
        always @(*) begin
          dir_bank_next[m][i] = (phase_i == LOAD_PHASE) ? givens_dir[i] : dir_bank_reg[m][i];
        end
      end
    end
  endgenerate

  integer b;
  always @(posedge clk) begin
    flip_bank_reg <= flip_bank_next;
    for (b = 0; b < 4; b = b + 1) dir_bank_reg[b] <= dir_bank_next[b];
  end

  // GIVENS ROTATIONS
  // Unit u of step m takes entry 2u + g[1], part g[0] (real, then imaginary) in cycle g.
  // The units are instances of hl_qrd_core. Unit u of step m > 0 takes its row k operand from
  // unit u of step m - 1 there, so only step 0 sends row k operands and only step 3 returns them.
  wire [QW-1:0] last_k_out [  0:UNITS-1];
  wire [QW-1:0] rot_row_out[0:4*UNITS-1];

  generate
    for (m = 0; m < 4; m = m + 1) begin : g_givens
      localparam integer START_SUM = GIVENS_START + m;
      localparam [1:0] START_PHASE = START_SUM[1:0];
      wire [1:0] slot = phase_i - START_PHASE;

      assign givens_rot_flip_o[m] = flip_bank_reg[m];
      assign givens_rot_dir_o[m*ITER+:ITER] = dir_bank_reg[m];

      for (s = 0; s < UNITS; s = s + 1) begin : g_unit
        localparam ROT = m * UNITS + s;
        if (2 * s >= NR + out_b(m)) begin : g_zero
          assign rot_row_out[ROT] = {QW{1'b0}};
          assign givens_rot_v_o[ROT*QW+:QW] = {QW{1'b0}};
          wire unused_rot_v = ^givens_rot_v_i[ROT*QW+:QW];
          if (m == 0) begin : g_first
            assign givens_rot_u_o[s*QW+:QW] = {QW{1'b0}};
          end
          if (m == 3) begin : g_last
            assign last_k_out[s] = {QW{1'b0}};
            wire unused_rot_u = ^givens_rot_u_i[s*QW+:QW];
          end
        end else begin : g_live
          wire [QW-1:0] pick_k  [0:3];
          wire [QW-1:0] pick_row[0:3];
          for (j = 0; j < 4; j = j + 1) begin : g_pick
            localparam ENTRY = 2 * s + j / 2;
            localparam PART = j % 2;
            if (ENTRY < NE && m < 3) begin : g_real
              assign pick_k[j]   = row_k_late[QW+ENTRY*CW+PART*QW+:QW];
              assign pick_row[j] = partner[(m<3)?m : 0][QW+ENTRY*CW+PART*QW+:QW];
            end else if (ENTRY < NE) begin : g_sigma_row
              assign pick_k[j]   = row_k_late[QW+ENTRY*CW+PART*QW+:QW];
              assign pick_row[j] = {QW{1'b0}};
            end else begin : g_idle
              assign pick_k[j]   = {QW{1'b0}};
              assign pick_row[j] = {QW{1'b0}};
            end
          end

          if (m == 0) begin : g_first
            assign givens_rot_u_o[s*QW+:QW] = pick_k[slot];
          end else begin : g_chain
            wire unused_pick_k = ^{pick_k[0], pick_k[1], pick_k[2], pick_k[3]};
          end

          if (m == 3) begin : g_last
            assign last_k_out[s] = givens_rot_u_i[s*QW+:QW];
          end

          assign givens_rot_v_o[ROT*QW+:QW] = pick_row[slot];
          assign rot_row_out[ROT] = givens_rot_v_i[ROT*QW+:QW];
        end
      end
    end
  endgenerate

  // ROW COLLECTION
  // Part g of unit u leaves Givens step m in phase 3 + m + g; the row is whole one cycle
  // after its last part.
  reg  [OROW_W-1:0] gather_row_reg [0:3];
  wire [OROW_W-1:0] gather_row_next[0:3];
  reg  [OROW_W-1:0] gather_k_reg;
  reg  [OROW_W-1:0] gather_k_next;
  wire [OROW_W-1:0] next_row       [0:3];
  wire [OROW_W-1:0] final_k;

  generate
    for (m = 0; m < 4; m = m + 1) begin : g_gather
      localparam LIVE_W = (NR + out_b(m)) * CW;
      for (e = 0; e < NE; e = e + 1) begin : g_entry
        for (j = 0; j < 2; j = j + 1) begin : g_part
          localparam integer TAKE_SUM = 3 + m + 2 * (e % 2) + j;
          localparam [1:0] TAKE_PHASE = TAKE_SUM[1:0];
          if (e * CW < LIVE_W) begin : g_live
            assign gather_row_next[m][e*CW+j*QW+:QW] = (phase_i == TAKE_PHASE) ?
                rot_row_out[m*UNITS+e/2] : gather_row_reg[m][e*CW+j*QW+:QW];
          end else begin : g_zero
            assign gather_row_next[m][e*CW+j*QW+:QW] = {QW{1'b0}};
          end
          if (m == 3) begin : g_k
            always @(*) begin
              gather_k_next[e*CW+j*QW+:QW] = (phase_i == TAKE_PHASE) ?
                  last_k_out[e/2] : gather_k_reg[e*CW+j*QW+:QW];
            end
          end
        end
      end

      localparam integer WHOLE_SUM = 3 + m;
      localparam [1:0] WHOLE_PHASE = WHOLE_SUM[1:0];
      localparam WAIT_FRAMES = (m == 0) ? 12 : (m == 1) ? 8 : (m == 2) ? 5 : 2;
      hl_qrd_fdelay #(
          .WIDTH (LIVE_W),
          .FRAMES(WAIT_FRAMES)
      ) u_next_row (
          .clk   (clk),
          .rst_n (rst_n),
          .load_i(phase_i == WHOLE_PHASE),
          .data_i(gather_row_reg[m][0+:LIVE_W]),
          .data_o(next_row[m][0+:LIVE_W])
      );

      if (LIVE_W < OROW_W) begin : g_zero_lanes
        assign next_row[m][OROW_W-1:LIVE_W] = {(OROW_W - LIVE_W) {1'b0}};
        wire unused_gather = ^gather_row_reg[m][OROW_W-1:LIVE_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    for (b = 0; b < 4; b = b + 1) gather_row_reg[b] <= gather_row_next[b];
    gather_k_reg <= gather_k_next;
  end

  hl_qrd_fdelay #(
      .WIDTH (OROW_W),
      .FRAMES(2)
  ) u_final_k (
      .clk   (clk),
      .rst_n (rst_n),
      .load_i(phase_i == 2'd2),
      .data_i(gather_k_reg),
      .data_o(final_k)
  );

  hl_qrd_fdelay #(
      .WIDTH (QW),
      .FRAMES(3)
  ) u_diag (
      .clk   (clk),
      .rst_n (rst_n),
      .load_i(phase_i == 2'd1),
      .data_i(givens_x),
      .data_o(diag_o)
  );

  assign rows_o = {next_row[3], next_row[2], next_row[1], next_row[0]};
  assign brow_o = final_k[NR*CW+:NB*CW];

  // SIDE DATA
  wire [NA*2-1:0] cols_late;

  hl_qrd_fdelay #(
      .WIDTH (SIDE_W + 2),
      .FRAMES(20)
  ) u_side (
      .clk   (clk),
      .rst_n (rst_n),
      .load_i(phase_i == 2'd0),
      .data_i({nss_m1_i, side_i}),
      .data_o({nss_m1_o, side_o})
  );

  hl_qrd_fdelay #(
      .WIDTH (NA * 2),
      .FRAMES(19)
  ) u_cols (
      .clk   (clk),
      .rst_n (rst_n),
      .load_i(phase_i == 2'd2),
      .data_i(pv_cols),
      .data_o(cols_late)
  );

  assign pivot_o = cols_late[1:0];

  // NORM UPDATE
  // Squares are split in 13-bit halves to keep one multiplier width per stage.
  generate
    if (NR > 0) begin : g_norm
      localparam HW = QW / 2;
      localparam SW = 2 * QW;
      localparam SQ_SHIFT = 16;  // sq(v) = v * v >> 16
      wire [NR*NW-1:0] norm_old;
      reg signed [2*HW+1:0] prod_hh_reg[0:2*NR-1];
      reg signed [2*HW+1:0] prod_hl_reg[0:2*NR-1];
      reg signed [2*HW+1:0] prod_ll_reg[0:2*NR-1];
      reg signed [2*HW+1:0] prod_hh_next[0:2*NR-1];
      reg signed [2*HW+1:0] prod_hl_next[0:2*NR-1];
      reg signed [2*HW+1:0] prod_ll_next[0:2*NR-1];
      reg signed [NW-1:0] square_reg[0:2*NR-1];
      reg signed [NW-1:0] square_next[0:2*NR-1];
      reg [NR*NW-1:0] norm_new_reg;
      reg [NR*NW-1:0] norm_new_next;
      reg signed [SW-1:0] full;
      reg signed [HW:0] high;
      reg signed [HW+1:0] low;

      hl_qrd_fdelay #(
          .WIDTH (NR * NW),
          .FRAMES(18)
      ) u_norm_old (
          .clk   (clk),
          .rst_n (rst_n),
          .load_i(phase_i == 2'd2),
          .data_i(pv_norms[NW+:NR*NW]),
          .data_o(norm_old)
      );

      integer n;
      always @(*) begin
        for (n = 0; n < 2 * NR; n = n + 1) begin
          high = {gather_k_reg[n*QW+QW-1], gather_k_reg[n*QW+HW+:HW]};
          low = {2'b00, gather_k_reg[n*QW+:HW]};
          prod_hh_next[n] = high * high;
          prod_hl_next[n] = high * low;
          prod_ll_next[n] = low * low;
        end
      end

      always @(*) begin
        for (n = 0; n < 2 * NR; n = n + 1) begin
          full = ({{(SW - 2 * HW - 2) {prod_hh_reg[n][2*HW+1]}}, prod_hh_reg[n]} <<< (2 * HW))
               + ({{(SW - 2 * HW - 2) {prod_hl_reg[n][2*HW+1]}}, prod_hl_reg[n]} <<< (HW + 1))
               + {{(SW - 2 * HW - 2) {1'b0}}, prod_ll_reg[n]};
          square_next[n] = full[SQ_SHIFT+:NW];
        end
      end

      always @(*) begin
        for (n = 0; n < NR; n = n + 1) begin
          norm_new_next[n*NW+:NW] = $signed(norm_old[n*NW+:NW]) - square_reg[2*n] -
              square_reg[2*n+1];
        end
      end

      always @(posedge clk) begin
        for (n = 0; n < 2 * NR; n = n + 1) begin
          prod_hh_reg[n] <= prod_hh_next[n];
          prod_hl_reg[n] <= prod_hl_next[n];
          prod_ll_reg[n] <= prod_ll_next[n];
          square_reg[n]  <= square_next[n];
        end
        norm_new_reg <= norm_new_next;
      end

      wire unused_full = ^full[SQ_SHIFT-1:0];
      wire unused_pivot_norm = ^pv_norms[0+:NW];

      hl_qrd_fdelay #(
          .WIDTH (NR * NW),
          .FRAMES(1)
      ) u_norm_new (
          .clk   (clk),
          .rst_n (rst_n),
          .load_i(phase_i == 2'd1),
          .data_i(norm_new_reg),
          .data_o(norms_o)
      );

      assign cols_o = cols_late[2+:NR*2];
      assign rrow_o = final_k[0+:NR*CW];
    end else begin : g_no_norm
      wire unused_last = ^{final_k, cols_late, pv_norms};
      assign norms_o = {NW{1'b0}};
      assign cols_o  = 2'b00;
      assign rrow_o  = {CW{1'b0}};
    end
  endgenerate

endmodule
