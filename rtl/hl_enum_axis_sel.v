// Ranked lists of one axis: the whole axis, then the near and far halves.
`include "hl_defs.vh"
`include "hl_enum.vh"

module hl_enum_axis_sel #(
    parameter R = 4,
    parameter HALVES = 1  // also the near-half and far-half lists
) (
    input  wire                                   clk,
    input  wire [ (2+HALVES)*R*(`HL_D_CAP+1)-1:0] dcap_i,
    input  wire [     (2+HALVES)*R*`HL_LVL_W-1:0] lvl_i,
    input  wire [               (2+HALVES)*R-1:0] valid_i,
    input  wire [                        2*R-1:0] near_i,
    input  wire [               2*R*`HL_RK_W-1:0] rank_full_i,
    input  wire [               2*R*`HL_RK_W-1:0] rank_near_i,
    input  wire [            4*`HL_ENUM_IX_W-1:0] bound_i,
    input  wire                                   flat_i,
    input  wire                                   near_neg_i,
    output wire [(1+2*HALVES)*R*`HL_ENUM_T_W-1:0] t_o,          // full, near, far
    output wire [   (1+2*HALVES)*R*`HL_LVL_W-1:0] lvl_o,
    output wire [             (1+2*HALVES)*R-1:0] valid_o,
    output wire                                   near_neg_o
);

  localparam TW = `HL_ENUM_T_W;
  localparam LW = `HL_LVL_W;
  localparam KW = `HL_RK_W;
  localparam IW = `HL_ENUM_IX_W;
  localparam NL = 1 + 2 * HALVES;
  localparam CAP = `HL_D_CAP;
  localparam CW = CAP + 1;

  integer                  i;
  integer                  j;
  integer                  n;

  // SELECT
  // With g = 0 every level of the axis has the same distance, so each list
  // is simply its levels in ascending order with one common term.
  reg signed [     IW-1:0] h0n;
  reg signed [     IW-1:0] h1n;
  reg signed [     IW-1:0] h0f;
  reg signed [     IW-1:0] top;
  reg signed [     IW-1:0] flat_lvl;
  reg        [     CW-1:0] dcap_flat;
  reg        [     KW-1:0] rank;
  reg        [NL*R*CW-1:0] dcap_next;
  reg        [NL*R*LW-1:0] lvl_s_next;
  reg        [   NL*R-1:0] valid_s_next;
  reg                      near_neg_s_next;
  wire                     unused_lvl = ^{flat_lvl[IW-1:LW]};

  always @(*) begin
    {h0n, h1n, h0f, top} = bound_i;
    dcap_flat = valid_i[0] ? dcap_i[0+:CW] : dcap_i[R*CW+:CW];
    dcap_next = {(NL * R * CW) {1'b0}};
    lvl_s_next = {(NL * R * LW) {1'b0}};
    valid_s_next = {(NL * R) {1'b0}};
    flat_lvl = {IW{1'b0}};
    near_neg_s_next = HALVES ? near_neg_i : 1'b0;
    for (i = 0; i < R; i = i + 1) begin
      rank = i[KW-1:0];
      if (flat_i) begin
        flat_lvl = i[IW-1:0];
        dcap_next[i*CW+:CW] = dcap_flat;
        lvl_s_next[i*LW+:LW] = flat_lvl[LW-1:0];
        valid_s_next[i] = (flat_lvl <= top);
      end else begin
        for (j = 0; j < 2 * R; j = j + 1) begin
          if (valid_i[j] && (rank_full_i[j*KW+:KW] == rank)) begin
            dcap_next[i*CW+:CW] = dcap_next[i*CW+:CW] | dcap_i[j*CW+:CW];
            lvl_s_next[i*LW+:LW] = lvl_s_next[i*LW+:LW] | lvl_i[j*LW+:LW];
            valid_s_next[i] = 1'b1;
          end
        end
      end

      if (HALVES) begin
        if (flat_i) begin
          flat_lvl = h0n + i[IW-1:0];
          dcap_next[(R+i)*CW+:CW] = dcap_flat;
          lvl_s_next[(R+i)*LW+:LW] = flat_lvl[LW-1:0];
          valid_s_next[R+i] = (flat_lvl <= h1n);

          flat_lvl = h0f + i[IW-1:0];
          dcap_next[(NL-1)*R*CW+i*CW+:CW] = dcap_flat;
          lvl_s_next[(NL-1)*R*LW+i*LW+:LW] = flat_lvl[LW-1:0];
          valid_s_next[(NL-1)*R+i] = valid_i[(NL-1)*R+i];
        end else begin
          for (j = 0; j < 2 * R; j = j + 1) begin
            if (valid_i[j] && near_i[j] && (rank_near_i[j*KW+:KW] == rank)) begin
              dcap_next[(R+i)*CW+:CW] = dcap_next[(R+i)*CW+:CW] | dcap_i[j*CW+:CW];
              lvl_s_next[(R+i)*LW+:LW] = lvl_s_next[(R+i)*LW+:LW] | lvl_i[j*LW+:LW];
              valid_s_next[R+i] = 1'b1;
            end
          end
          dcap_next[(NL-1)*R*CW+i*CW+:CW] = dcap_i[(NL-1)*R*CW+i*CW+:CW];
          lvl_s_next[(NL-1)*R*LW+i*LW+:LW] = lvl_i[(NL-1)*R*LW+i*LW+:LW];
          valid_s_next[(NL-1)*R+i] = valid_i[(NL-1)*R+i];
        end
      end
    end
  end

  generate
    if (!HALVES) begin : g_full_only
      wire unused_halves = ^{near_i, rank_near_i, bound_i[IW+:3*IW], near_neg_i};
    end
  endgenerate

  reg [NL*R*CW-1:0] dcap_reg;
  reg [NL*R*LW-1:0] lvl_s_reg;
  reg [   NL*R-1:0] valid_s_reg;
  reg               near_neg_s_reg;

  always @(posedge clk) begin
    dcap_reg       <= dcap_next;
    lvl_s_reg      <= lvl_s_next;
    valid_s_reg    <= valid_s_next;
    near_neg_s_reg <= near_neg_s_next;
  end

  // TERMS
  // Only the kept entries are squared, t = rnd(d^2, 8). A capped distance
  // is exactly 2^CAP with its low bits clear, so its cap bit becomes the top
  // bit of t and only the low bits are squared. Each cross product of two
  // bits is added once at twice its weight, which halves the partial products.
  function automatic [TW-1:0] term;
    input [CW-1:0] d;
    reg [2*CAP-1:0] sum;
    reg [2*CAP-1:0] row;
    integer b;
    begin
      sum = {{(2 * CAP - 8) {1'b0}}, 8'd128};
      for (b = 0; b < CAP; b = b + 1) begin
        row = {{CAP{1'b0}}, d[CAP-1:0]} >> (b + 1);
        row = ((row & {(2 * CAP) {d[b]}}) << (2 * b + 2)) | ({{(2 * CAP - 1) {1'b0}}, d[b]} << (2 * b));
        sum = sum + row;
      end
      term = {d[CAP], sum[2*CAP-1:8]};
    end
  endfunction

  reg [NL*R*TW-1:0] t_next;
  reg [NL*R*LW-1:0] lvl_next;
  reg [   NL*R-1:0] valid_next;
  reg               near_neg_next;

  always @(*) begin
    for (n = 0; n < NL * R; n = n + 1) t_next[n*TW+:TW] = term(dcap_reg[n*CW+:CW]);
    lvl_next      = lvl_s_reg;
    valid_next    = valid_s_reg;
    near_neg_next = near_neg_s_reg;
  end

  reg [NL*R*TW-1:0] t_reg;
  reg [NL*R*LW-1:0] lvl_reg;
  reg [   NL*R-1:0] valid_reg;
  reg               near_neg_reg;

  always @(posedge clk) begin
    t_reg        <= t_next;
    lvl_reg      <= lvl_next;
    valid_reg    <= valid_next;
    near_neg_reg <= near_neg_next;
  end

  assign t_o = t_reg;
  assign lvl_o = lvl_reg;
  assign valid_o = valid_reg;
  assign near_neg_o = near_neg_reg;

endmodule
