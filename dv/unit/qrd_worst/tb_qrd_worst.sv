module tb_qrd_worst;

  tb_qrd bench ();

endmodule
