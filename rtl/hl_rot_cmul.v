// Three-product complex multiplier of one qh entry by one scaled sample, products registered.
`include "hl_defs.vh"

module hl_rot_cmul #(
    parameter M_W = 16,  // scaled sample part
    parameter K_W = 35   // one product
) (
    input  wire                  clk,
    input  wire [2*`HL_QH_W-1:0] q_i,
    input  wire [       M_W-1:0] m_re_i,
    input  wire [         M_W:0] m_dif_i,  // m_im - m_re
    input  wire [         M_W:0] m_sum_i,  // m_re + m_im
    output wire [     3*K_W-1:0] k_o       // {k3, k2, k1}
);

  localparam QW = `HL_QH_W;

  // With q = a + jb and m = c + jd: re = k1 - k3, im = k1 + k2.
  wire signed [ QW-1:0] q_re = q_i[QW-1:0];
  wire signed [ QW-1:0] q_im = q_i[2*QW-1:QW];
  wire signed [   QW:0] q_sum = {q_re[QW-1], q_re} + {q_im[QW-1], q_im};

  reg signed  [K_W-1:0] k1_reg;
  reg signed  [K_W-1:0] k1_next;
  reg signed  [K_W-1:0] k2_reg;
  reg signed  [K_W-1:0] k2_next;
  reg signed  [K_W-1:0] k3_reg;
  reg signed  [K_W-1:0] k3_next;

  always @(*) begin
    k1_next = $signed(m_re_i) * q_sum;
    k2_next = q_re * $signed(m_dif_i);
    k3_next = q_im * $signed(m_sum_i);
  end

  always @(posedge clk) begin
    k1_reg <= k1_next;
    k2_reg <= k2_next;
    k3_reg <= k3_next;
  end

  assign k_o = {k3_reg, k2_reg, k1_reg};

endmodule
