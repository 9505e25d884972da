module tb_qrd_post_small;

  tb_qrd_post #(
      .MaxStreams(2),
      .MaxRx     (2)
  ) u_reduced ();

endmodule
