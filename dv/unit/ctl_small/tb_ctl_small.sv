module tb_ctl_small;

  tb_ctl #(
      .MaxStreams(2),
      .MaxRx     (2),
      .BankTones (256)
  ) u_reduced ();

endmodule
