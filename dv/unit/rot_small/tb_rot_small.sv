module tb_rot_small;

  tb_rot #(
      .MaxStreams(2),
      .MaxRx     (2)
  ) u_tb ();

endmodule
