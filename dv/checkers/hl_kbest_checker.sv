`include "hl_defs.vh"

module hl_kbest_checker #(
    parameter int K_MAX = 16
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        vec_valid_i,
    input logic [       `HL_CTX_W-1:0] vec_ctx_i,
    input logic                        list_valid_o,
    input logic [       `HL_CTX_W-1:0] list_ctx_o,
    input logic [           K_MAX-1:0] list_live_o,
    input logic [ K_MAX*`HL_MET_W-1:0] list_metric_o,
    input logic [K_MAX*`HL_PATH_W-1:0] list_path_o
);

  localparam int Latency = `HL_T_LIST - `HL_T_VEC;
  localparam int MW = `HL_MET_W;

  wire tree_in = vec_valid_i
      && vec_ctx_i[`HL_CTX_MW_LSB+`HL_MW_DET_LSB+:`HL_DET_W] == `HL_DET_KBEST;
  wire [`HL_KSEL_W-1:0] list_ksel = list_ctx_o[`HL_CTX_MW_LSB+`HL_MW_KSEL_LSB+:`HL_KSEL_W];

  // A vector admitted before a reset never leaves, so the latency checks wait
  // until the pipe holds only vectors that came after the reset.
  int unsigned since_reset;

  always @(posedge clk) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < Latency + 1) since_reset <= since_reset + 1;
  end

  wire settled = since_reset > Latency;

  // SPACING AND LATENCY
  a_spacing: assert property (@(posedge clk) disable iff (!rst_n)
      list_valid_o |=> !list_valid_o);

  a_latency: assert property (@(posedge clk) disable iff (!rst_n)
      tree_in |-> ##Latency list_valid_o);

  a_no_stray: assert property (@(posedge clk) disable iff (!rst_n)
      settled && list_valid_o |-> $past(tree_in, Latency));

  // LIST SHAPE
  // Every level keeps at least one child of its first parent, so entry 0 is
  // always live, and live entries form a prefix of at most K.
  a_first_live: assert property (@(posedge clk) disable iff (!rst_n)
      list_valid_o |-> list_live_o[0]);

  a_prefix: assert property (@(posedge clk) disable iff (!rst_n)
      list_valid_o |-> ((list_live_o & (list_live_o + 1'b1)) == '0));

  genvar e;
  generate
    for (e = 0; e < K_MAX; e = e + 1) begin : g_entry
      a_within_k: assert property (@(posedge clk) disable iff (!rst_n)
          list_valid_o && list_live_o[e] |-> (e / 4) <= list_ksel);

      a_dead_zero: assert property (@(posedge clk) disable iff (!rst_n)
          list_valid_o && !list_live_o[e]
          |-> list_metric_o[e*MW+:MW] == '0 && list_path_o[e*`HL_PATH_W+:`HL_PATH_W] == '0);

      if (e > 0) begin : g_order
        a_sorted: assert property (@(posedge clk) disable iff (!rst_n)
            list_valid_o && list_live_o[e] |-> list_metric_o[(e-1)*MW+:MW] <= list_metric_o[e*MW+:MW]);
      end
    end
  endgenerate

endmodule
