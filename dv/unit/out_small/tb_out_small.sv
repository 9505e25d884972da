module tb_out_small;

  tb_out #(
      .MaxStreams(2)
  ) u_tb ();

endmodule
