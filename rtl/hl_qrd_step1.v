// Column step 1 of the sorted QR under a module name of its own, laid out as one block.
`include "hl_defs.vh"

module hl_qrd_step1 #(
    parameter MAX_STREAMS = 4,
    parameter MAX_RX      = 4
) (
    input  wire                                                      clk,
    input  wire                                                      rst_n,
    input  wire [                                               1:0] phase_i,
    input  wire [             8*(MAX_STREAMS+MAX_RX-1)*`HL_QR_W-1:0] rows_i,
    input  wire [                    (MAX_STREAMS-1)*`HL_NORM_W-1:0] norms_i,
    input  wire [                             (MAX_STREAMS-1)*2-1:0] cols_i,
    input  wire [                                   `HL_SIGMA_W-1:0] sigma_i,
    input  wire [                                               1:0] nss_m1_i,
    input  wire [ `HL_TONE_W+`HL_EXP_W+`HL_NSHIFT_W+`HL_SIGMA_W+5:0] side_i,
    output wire [             8*(MAX_STREAMS+MAX_RX-2)*`HL_QR_W-1:0] rows_o,
    output wire [((MAX_STREAMS>2)?MAX_STREAMS-2 : 1)*`HL_NORM_W-1:0] norms_o,
    output wire [         ((MAX_STREAMS>2)?MAX_STREAMS-2 : 1)*2-1:0] cols_o,
    output wire [                                               1:0] pivot_o,
    output wire [                                   `HL_SIGMA_W-1:0] sigma_o,
    output wire [                                               1:0] nss_m1_o,
    output wire [ `HL_TONE_W+`HL_EXP_W+`HL_NSHIFT_W+`HL_SIGMA_W+5:0] side_o,
    output wire [                                      `HL_QR_W-1:0] diag_o,
    output wire [((MAX_STREAMS>2)?MAX_STREAMS-2 : 1)*2*`HL_QR_W-1:0] rrow_o,
    output wire [                             MAX_RX*2*`HL_QR_W-1:0] brow_o,
    output wire [                                      `HL_QR_W-1:0] phase_vec_x_o,
    output wire [                                      `HL_QR_W-1:0] phase_vec_y_o,
    input  wire [                                      `HL_QR_W-1:0] phase_vec_x_i,
    input  wire                                                      phase_vec_flip_i,
    input  wire [                                   `HL_QR_ITER-1:0] phase_vec_dir_i,
    output wire                                                      phase_rot_flip_o,
    output wire [                                   `HL_QR_ITER-1:0] phase_rot_dir_o,
    output wire [             2*(MAX_STREAMS+MAX_RX-2)*`HL_QR_W-1:0] phase_rot_o,
    input  wire [             2*(MAX_STREAMS+MAX_RX-2)*`HL_QR_W-1:0] phase_rot_i,
    output wire [                                      `HL_QR_W-1:0] givens_vec_x_o,
    output wire [                                      `HL_QR_W-1:0] givens_vec_y_o,
    input  wire [                                      `HL_QR_W-1:0] givens_vec_x_i,
    input  wire                                                      givens_vec_flip_i,
    input  wire [                                   `HL_QR_ITER-1:0] givens_vec_dir_i,
    output wire [                                               3:0] givens_rot_flip_o,
    output wire [                                 4*`HL_QR_ITER-1:0] givens_rot_dir_o,
    output wire [       ((2*(MAX_STREAMS+MAX_RX)-1)/4)*`HL_QR_W-1:0] givens_rot_u_o,
    output wire [     4*((2*(MAX_STREAMS+MAX_RX)-1)/4)*`HL_QR_W-1:0] givens_rot_v_o,
    input  wire [       ((2*(MAX_STREAMS+MAX_RX)-1)/4)*`HL_QR_W-1:0] givens_rot_u_i,
    input  wire [     4*((2*(MAX_STREAMS+MAX_RX)-1)/4)*`HL_QR_W-1:0] givens_rot_v_i
);

  // side bundle of hl_qrd_core
  localparam SIDE_W = `HL_TONE_W + `HL_EXP_W + `HL_NSHIFT_W + `HL_SIGMA_W + 6;

  hl_qrd_step #(
      .STEP       (1),
      .SIDE_W     (SIDE_W),
      .MAX_STREAMS(MAX_STREAMS),
      .MAX_RX     (MAX_RX)
  ) u_step (
      .clk              (clk),
      .rst_n            (rst_n),
      .phase_i          (phase_i),
      .rows_i           (rows_i),
      .norms_i          (norms_i),
      .cols_i           (cols_i),
      .sigma_i          (sigma_i),
      .nss_m1_i         (nss_m1_i),
      .side_i           (side_i),
      .rows_o           (rows_o),
      .norms_o          (norms_o),
      .cols_o           (cols_o),
      .pivot_o          (pivot_o),
      .sigma_o          (sigma_o),
      .nss_m1_o         (nss_m1_o),
      .side_o           (side_o),
      .diag_o           (diag_o),
      .rrow_o           (rrow_o),
      .brow_o           (brow_o),
      .phase_vec_x_o    (phase_vec_x_o),
      .phase_vec_y_o    (phase_vec_y_o),
      .phase_vec_x_i    (phase_vec_x_i),
      .phase_vec_flip_i (phase_vec_flip_i),
      .phase_vec_dir_i  (phase_vec_dir_i),
      .phase_rot_flip_o (phase_rot_flip_o),
      .phase_rot_dir_o  (phase_rot_dir_o),
      .phase_rot_o      (phase_rot_o),
      .phase_rot_i      (phase_rot_i),
      .givens_vec_x_o   (givens_vec_x_o),
      .givens_vec_y_o   (givens_vec_y_o),
      .givens_vec_x_i   (givens_vec_x_i),
      .givens_vec_flip_i(givens_vec_flip_i),
      .givens_vec_dir_i (givens_vec_dir_i),
      .givens_rot_flip_o(givens_rot_flip_o),
      .givens_rot_dir_o (givens_rot_dir_o),
      .givens_rot_u_o   (givens_rot_u_o),
      .givens_rot_v_o   (givens_rot_v_o),
      .givens_rot_u_i   (givens_rot_u_i),
      .givens_rot_v_i   (givens_rot_v_i)
  );

endmodule
