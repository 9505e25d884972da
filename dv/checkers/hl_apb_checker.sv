`include "hl_defs.vh"

module hl_apb_checker #(
    parameter bit STOP_ON_ERROR = 1'b1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_apb_psel,
    input logic                      s_apb_penable,
    input logic                      s_apb_pwrite,
    input logic [`HL_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [`HL_APB_DATA_W-1:0] s_apb_pwdata,
    input logic [               3:0] s_apb_pstrb,
    input logic [               2:0] s_apb_pprot,
    input logic [`HL_APB_DATA_W-1:0] s_apb_prdata,
    input logic                      s_apb_pready,
    input logic                      s_apb_pslverr
);

  int unsigned errors = 0;

  function automatic void fail(string text);
    errors++;
    if (STOP_ON_ERROR) $error("hl_apb_checker: %s", text);
    else $display("hl_apb_checker: %t: %s", $time, text);
  endfunction

  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;
  wire waiting = access && !s_apb_pready;

  // PHASES
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access)
  else fail("setup phase not followed by an access phase");

  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable |-> s_apb_psel)
  else fail("penable without psel");

  assert property (@(posedge clk) disable iff (!rst_n) access && !$past(setup) |-> $past(waiting))
  else fail("access phase without a setup phase");

  // STABLE TRANSFER
  assert property (@(posedge clk) disable iff (!rst_n) setup || waiting |=> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pstrb
  ) && $stable(
      s_apb_pprot
  ))
  else fail("address or control changed during a transfer");

  assert property (@(posedge clk) disable iff (!rst_n)
      (setup || waiting) && s_apb_pwrite |=> $stable(
      s_apb_pwdata
  ))
  else fail("write data changed during a transfer");

  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && !s_apb_pwrite |-> s_apb_pstrb == 4'b0)
  else fail("pstrb not zero on a read");

  // RESPONSE
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> access && s_apb_pready)
  else fail("pslverr outside a completing access phase");

  // READY AROUND RESET
  logic rst_n_q;

  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if ((!rst_n || rst_n_q !== 1'b1) && s_apb_pready)
      fail("pready high in reset or the cycle after");
    if (rst_n && rst_n_q === 1'b1 && access && !s_apb_pready) fail("wait state inserted");
  end

endmodule

bind hl_ctl hl_apb_checker u_apb_checker (.*);
