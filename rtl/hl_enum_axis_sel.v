// Ranked lists of one axis: the whole axis, then the near and far halves.
`include "hl_defs.vh"
`include "hl_enum.vh"

module hl_enum_axis_sel #(
    parameter R      = 4,
    parameter HALVES = 1,  // near-half list
    parameter FAR    = 1   // far-half list
) (
    input  wire                                     clk,
    input  wire [           (2+FAR)*R*`HL_DQ_W-1:0] dq_i,
    input  wire [          (2+FAR)*R*`HL_LVL_W-1:0] lvl_i,
    input  wire [                    (2+FAR)*R-1:0] valid_i,
    input  wire [                          2*R-1:0] near_i,
    input  wire [                 2*R*`HL_RK_W-1:0] rank_full_i,
    input  wire [                 2*R*`HL_RK_W-1:0] rank_near_i,
    input  wire [              4*`HL_ENUM_IX_W-1:0] bound_i,
    input  wire                                     flat_i,
    output wire [(1+HALVES+FAR)*R*`HL_ENUM_T_W-1:0] t_o,          // full, near, far
    output wire [   (1+HALVES+FAR)*R*`HL_LVL_W-1:0] lvl_o,
    output wire [             (1+HALVES+FAR)*R-1:0] valid_o
);

  localparam TW = `HL_ENUM_T_W;
  localparam LW = `HL_LVL_W;
  localparam KW = `HL_RK_W;
  localparam IW = `HL_ENUM_IX_W;
  localparam QW = `HL_DQ_W;
  localparam NL = 1 + HALVES + FAR;
  localparam FAR_IN = 2 * R;  // first far slot of the window
  localparam FAR_OUT = (1 + HALVES) * R;  // first entry of the far list
  localparam SQ_W = 2 * QW;
  localparam RND = 8;  // dq^2 in Q.16 to t in Q14.8

  integer                  i;
  integer                  j;
  integer                  n;

  // SELECT
  // With g = 0 every level of the axis has the same distance, so each list
  // is simply its levels in ascending order with one common dq.
  reg signed [     IW-1:0] h0n;
  reg signed [     IW-1:0] h1n;
  reg signed [     IW-1:0] h0f;
  reg signed [     IW-1:0] top;
  reg signed [     IW-1:0] flat_lvl;
  reg        [     QW-1:0] dq_flat;
  reg        [     KW-1:0] rank;
  reg        [NL*R*QW-1:0] dq_next;
  reg        [NL*R*LW-1:0] lvl_s_next;
  reg        [   NL*R-1:0] valid_s_next;
  wire                     unused_lvl = ^{flat_lvl[IW-1:LW]};

  always @(*) begin
    {h0n, h1n, h0f, top} = bound_i;
    dq_flat = valid_i[0] ? dq_i[0+:QW] : dq_i[R*QW+:QW];
    dq_next = {(NL * R * QW) {1'b0}};
    lvl_s_next = {(NL * R * LW) {1'b0}};
    valid_s_next = {(NL * R) {1'b0}};
    flat_lvl = {IW{1'b0}};
    for (i = 0; i < R; i = i + 1) begin
      rank = i[KW-1:0];
      if (flat_i) begin
        flat_lvl = i[IW-1:0];
        dq_next[i*QW+:QW] = dq_flat;
        lvl_s_next[i*LW+:LW] = flat_lvl[LW-1:0];
        valid_s_next[i] = (flat_lvl <= top);
      end else begin
        for (j = 0; j < 2 * R; j = j + 1) begin
          if (valid_i[j] && (rank_full_i[j*KW+:KW] == rank)) begin
            dq_next[i*QW+:QW] = dq_next[i*QW+:QW] | dq_i[j*QW+:QW];
            lvl_s_next[i*LW+:LW] = lvl_s_next[i*LW+:LW] | lvl_i[j*LW+:LW];
            valid_s_next[i] = 1'b1;
          end
        end
      end

      if (HALVES) begin
        if (flat_i) begin
          flat_lvl = h0n + i[IW-1:0];
          dq_next[(R+i)*QW+:QW] = dq_flat;
          lvl_s_next[(R+i)*LW+:LW] = flat_lvl[LW-1:0];
          valid_s_next[R+i] = (flat_lvl <= h1n);
        end else begin
          for (j = 0; j < 2 * R; j = j + 1) begin
            if (valid_i[j] && near_i[j] && (rank_near_i[j*KW+:KW] == rank)) begin
              dq_next[(R+i)*QW+:QW] = dq_next[(R+i)*QW+:QW] | dq_i[j*QW+:QW];
              lvl_s_next[(R+i)*LW+:LW] = lvl_s_next[(R+i)*LW+:LW] | lvl_i[j*LW+:LW];
              valid_s_next[R+i] = 1'b1;
            end
          end
        end
      end

      if (FAR) begin
        if (flat_i) begin
          flat_lvl = h0f + i[IW-1:0];
          dq_next[(FAR_OUT+i)*QW+:QW] = dq_flat;
          lvl_s_next[(FAR_OUT+i)*LW+:LW] = flat_lvl[LW-1:0];
        end else begin
          dq_next[(FAR_OUT+i)*QW+:QW] = dq_i[(FAR_IN+i)*QW+:QW];
          lvl_s_next[(FAR_OUT+i)*LW+:LW] = lvl_i[(FAR_IN+i)*LW+:LW];
        end
        valid_s_next[FAR_OUT+i] = valid_i[FAR_IN+i];
      end
    end
  end

  generate
    if (!HALVES) begin : g_no_near
      wire unused_near = ^{near_i, rank_near_i, bound_i[2*IW+:2*IW]};
    end
    if (!FAR) begin : g_no_far
      wire unused_far = ^bound_i[IW+:IW];
    end
  endgenerate

  reg [NL*R*QW-1:0] dq_reg;
  reg [NL*R*LW-1:0] lvl_s_reg;
  reg [   NL*R-1:0] valid_s_reg;

  always @(posedge clk) begin
    dq_reg      <= dq_next;
    lvl_s_reg   <= lvl_s_next;
    valid_s_reg <= valid_s_next;
  end

  // TERMS
  // Only the kept entries are squared, t = rnd(dq^2, 8). Each cross product
  // of two bits is added once at twice its weight, which halves the partial
  // products.
  function automatic [TW-1:0] term;
    input [QW-1:0] d;
    reg [SQ_W-1:0] sum;
    reg [SQ_W-1:0] row;
    integer b;
    begin
      sum = {{(SQ_W - RND) {1'b0}}, 1'b1, {(RND - 1) {1'b0}}};
      for (b = 0; b < QW; b = b + 1) begin
        row = {{QW{1'b0}}, d} >> (b + 1);
        row = ((row & {SQ_W{d[b]}}) << (2 * b + 2)) | ({{(SQ_W - 1) {1'b0}}, d[b]} << (2 * b));
        sum = sum + row;
      end
      term = sum[RND+:TW];
    end
  endfunction

  reg [NL*R*TW-1:0] t_next;
  reg [NL*R*LW-1:0] lvl_next;
  reg [   NL*R-1:0] valid_next;

  always @(*) begin
    for (n = 0; n < NL * R; n = n + 1) t_next[n*TW+:TW] = term(dq_reg[n*QW+:QW]);
    lvl_next   = lvl_s_reg;
    valid_next = valid_s_reg;
  end

  reg [NL*R*TW-1:0] t_reg;
  reg [NL*R*LW-1:0] lvl_reg;
  reg [   NL*R-1:0] valid_reg;

  always @(posedge clk) begin
    t_reg     <= t_next;
    lvl_reg   <= lvl_next;
    valid_reg <= valid_next;
  end

  assign t_o = t_reg;
  assign lvl_o = lvl_reg;
  assign valid_o = valid_reg;

endmodule
