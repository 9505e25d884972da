`timescale 1ns / 1ps

module tb_qrd_core_small;

  tb_qrd_core #(
      .MAX_STREAMS(2),
      .MAX_RX     (2)
  ) u_tb ();

endmodule
