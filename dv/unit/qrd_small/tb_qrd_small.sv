module tb_qrd_small;

  tb_qrd #(
      .MAX_STREAMS(2),
      .MAX_RX     (2)
  ) bench ();

endmodule
