// One level of the merge tree: pairs of sorted groups merged by a bitonic network.
module hl_kbest_mlevel #(
    parameter GROUPS = 2,   // sorted input groups, even
    parameter N      = 4,   // entries per input group, a power of two
    parameter T      = 16,  // longest output group, a power of two at least N
    parameter KEY_W  = 32,
    parameter EW     = 44,  // entry width, key in the upper KEY_W bits
    parameter STAGE0 = 1    // overall index of the first compare stage
) (
    input  wire                                            clk,
    input  wire                                            tag_i,
    input  wire [                         GROUPS*N*EW-1:0] data_i,
    output wire                                            tag_o,
    output wire [(GROUPS/2)*((2*N <= T) ? 2*N : T)*EW-1:0] data_o
);

  // Two groups of N are merged whole when the result fits in T, as a then b
  // reversed. Otherwise the first stage keeps min(a[i], b[T-1-i]), which holds
  // the T smallest entries as a bitonic sequence. Half-cleaners finish either
  // case, and a register follows every odd stage.
  localparam FOLD = (2 * N <= T) ? 1 : 0;
  localparam M = FOLD ? 2 * N : T;
  localparam OUT_G = GROUPS / 2;
  localparam W = OUT_G * M * EW;
  localparam STAGES = $clog2(M) + 1 - FOLD;

  genvar st;
  genvar gi;
  genvar i;

  generate
    for (st = 0; st < STAGES; st = st + 1) begin : g_stage
      wire [W-1:0] stage_next;
      wire [W-1:0] stage_out;
      wire         tag_in;
      wire         tag_out;

      // COMPARE STAGE
      if (st == 0) begin : g_pair
        assign tag_in = tag_i;
        for (gi = 0; gi < OUT_G; gi = gi + 1) begin : g_group
          for (i = 0; i < (FOLD ? N : T); i = i + 1) begin : g_cas
            wire [EW-1:0] a = data_i[((2*gi)*N+i)*EW+:EW];
            wire [EW-1:0] b = data_i[((2*gi+1)*N+(FOLD?N : T)-1-i)*EW+:EW];
            wire swap = a[EW-1-:KEY_W] > b[EW-1-:KEY_W];
            assign stage_next[(gi*M+i)*EW+:EW] = swap ? b : a;
            if (FOLD) begin : g_upper
              assign stage_next[(gi*M+i+N)*EW+:EW] = swap ? a : b;
            end
          end
        end
      end else begin : g_clean
        localparam D = FOLD ? (M >> (st + 1)) : (M >> st);
        assign tag_in = g_stage[st-1].tag_out;
        for (i = 0; i < OUT_G * M; i = i + 1) begin : g_cas
          if ((i & D) == 0) begin : g_low
            wire [EW-1:0] a = g_stage[st-1].stage_out[i*EW+:EW];
            wire [EW-1:0] b = g_stage[st-1].stage_out[(i+D)*EW+:EW];
            wire swap = a[EW-1-:KEY_W] > b[EW-1-:KEY_W];
            assign stage_next[i*EW+:EW] = swap ? b : a;
            assign stage_next[(i+D)*EW+:EW] = swap ? a : b;
          end
        end
      end

      // PIPELINE REGISTER
      if ((STAGE0 + st) % 2 == 1) begin : g_reg
        reg [W-1:0] stage_reg;
        reg         tag_reg;
        reg         tag_next;

        always @(*) begin
          tag_next = tag_in;
        end

        always @(posedge clk) begin
          stage_reg <= stage_next;
          tag_reg   <= tag_next;
        end

        assign stage_out = stage_reg;
        assign tag_out   = tag_reg;
      end else begin : g_wire
        assign stage_out = stage_next;
        assign tag_out   = tag_in;
      end
    end
  endgenerate

  assign data_o = g_stage[STAGES-1].stage_out;
  assign tag_o  = g_stage[STAGES-1].tag_out;

endmodule
