module hl_axis_checker #(
    parameter int    DATA_W     = 128,
    parameter int    USER_W     = 17,
    parameter bit    DUT_MASTER = 1'b0,
    parameter string NAME       = "axis"
) (
    input wire              clk,
    input wire              rst_n,
    input wire              tvalid,
    input wire              tready,
    input wire [DATA_W-1:0] tdata,
    input wire [USER_W-1:0] tuser,
    input wire              tlast
);

  import hl_check_pkg::*;

  reg rst_q;  // rst_n of the previous cycle

  always @(posedge clk) rst_q <= rst_n;

  wire blocked = !rst_n || !rst_q;

  // NO TRANSFER IN RESET OR THE CYCLE AFTER
  a_no_xfer_in_reset :
  assert property (@(posedge clk) blocked |-> !(tvalid && tready))
  else fail($sformatf("AXIS %s transfer during reset or the cycle after", NAME));

  generate
    if (DUT_MASTER) begin : g_master
      a_valid_low_in_reset :
      assert property (@(posedge clk) blocked |-> !tvalid)
      else fail($sformatf("AXIS %s tvalid high during reset or the cycle after", NAME));
    end else begin : g_slave
      a_ready_low_in_reset :
      assert property (@(posedge clk) blocked |-> !tready)
      else fail($sformatf("AXIS %s tready high during reset or the cycle after", NAME));
    end
  endgenerate

  // MASTER HOLDS UNTIL THE HANDSHAKE
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else fail($sformatf("AXIS %s tvalid dropped before the handshake", NAME));

  a_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tvalid && !tready |=> $stable(tdata) && $stable(tuser) && $stable(tlast))
  else fail($sformatf("AXIS %s payload changed before the handshake", NAME));

endmodule
