module tb_csi_small;

  tb_csi #(
      .TONES      ('{256, 2048}),
      .STREAMS    ('{2, 3}),
      .RX         ('{2, 4}),
      .SEEDS      ('{31, 37}),
      .ROOT_CHECKS(0),
      .NOISE_SWEEP(0)
  ) u_tb ();

endmodule
