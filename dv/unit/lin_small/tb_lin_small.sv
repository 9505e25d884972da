module tb_lin_small;

  tb_lin #(
      .MaxStreams(2)
  ) u_tb ();

endmodule
