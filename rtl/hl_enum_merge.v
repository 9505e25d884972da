// First NO entries of two ascending lists, by a truncated bitonic merge.
module hl_enum_merge #(
    parameter NA = 4,     // entries of list a
    parameter NB = 4,     // entries of list b
    parameter NO = 4,     // entries kept, at most NA + NB
    parameter KW = 34,    // key width, in the top bits of an entry
    parameter EW = 46,    // entry width
    parameter PHASE = 0   // comparator stages already spent in the input cycle
) (
    input  wire             clk,
    input  wire [NA*EW-1:0] a_i,
    input  wire [NB*EW-1:0] b_i,
    output wire [NO*EW-1:0] entry_o
);

  function integer pow2_above;
    input integer n;
    begin
      pow2_above = 1;
      while (pow2_above < n) pow2_above = pow2_above * 2;
    end
  endfunction

  function integer log2;
    input integer n;
    begin
      log2 = 0;
      while ((1 << log2) < n) log2 = log2 + 1;
    end
  endfunction

  localparam K = pow2_above(NO);
  localparam NS = log2(K) + 1;

  // Slots that can hold an entry after stage s. Stage 0 takes the smaller of
  // a[i] and b[K-1-i], which leaves the K smallest entries as a bitonic
  // sequence, and stages 1 to NS-1 sort it. Empty slots are routed at
  // elaboration, so only slots that can both be filled get a comparator.
  function [63:0] filled;
    input integer s;
    integer n;
    integer i;
    integer d;
    reg [63:0] now;
    reg [63:0] after;
    begin
      now = 64'd0;
      for (i = 0; i < K; i = i + 1) now[i] = (i < NA) || (K - 1 - i < NB);
      for (n = 1; n <= s; n = n + 1) begin
        d = K >> n;
        after = now;
        for (i = 0; i < K; i = i + 1) begin
          if ((i & d) == 0) begin
            after[i]   = now[i] | now[i+d];
            after[i+d] = now[i] & now[i+d];
          end
        end
        now = after;
      end
      filled = now;
    end
  endfunction

  function integer comparators;
    input integer s;
    integer i;
    integer d;
    reg [63:0] occupied;
    begin
      comparators = 0;
      if (s == 0) begin
        for (i = 0; i < K; i = i + 1)
        if ((i < NA) && (K - 1 - i < NB)) comparators = comparators + 1;
      end else begin
        d = K >> s;
        occupied = filled(s - 1);
        for (i = 0; i < K; i = i + 1)
        if (((i & d) == 0) && occupied[i] && occupied[i+d]) comparators = comparators + 1;
      end
    end
  endfunction

  // Stages with a comparator, up to and including stage s.
  function integer depth;
    input integer s;
    integer n;
    begin
      depth = 0;
      for (n = 0; n <= s; n = n + 1) if (comparators(n) > 0) depth = depth + 1;
    end
  endfunction

  genvar s;
  genvar i;

  generate
    for (s = 0; s < NS; s = s + 1) begin : g_stage
      localparam D = K >> s;
      localparam [63:0] FULL_IN = (s == 0) ? 64'd0 : filled(s - 1);
      localparam CLOSE = (comparators(s) > 0) && ((PHASE + depth(s)) % 2 == 0);

      wire [K*EW-1:0] result;
      wire [K*EW-1:0] value;

      // MIN STAGE
      if (s == 0) begin : g_min
        for (i = 0; i < K; i = i + 1) begin : g_slot
          if ((i < NA) && (K - 1 - i < NB)) begin : g_compare
            wire [EW-1:0] a = a_i[i*EW+:EW];
            wire [EW-1:0] b = b_i[(K-1-i)*EW+:EW];
            assign result[i*EW+:EW] = (b[EW-1-:KW] < a[EW-1-:KW]) ? b : a;
          end else if (i < NA) begin : g_a
            assign result[i*EW+:EW] = a_i[i*EW+:EW];
          end else if (K - 1 - i < NB) begin : g_b
            assign result[i*EW+:EW] = b_i[(K-1-i)*EW+:EW];
          end else begin : g_empty
            assign result[i*EW+:EW] = {EW{1'b0}};
          end
        end

        // SORT STAGES
      end else begin : g_sort
        wire [K*EW-1:0] prior = g_stage[s-1].value;
        wire unused_prior = ^prior;  // empty slots are never read

        for (i = 0; i < K; i = i + 1) begin : g_slot
          if ((i & D) == 0) begin : g_pair
            if (FULL_IN[i] && FULL_IN[i+D]) begin : g_compare
              wire [EW-1:0] low = prior[i*EW+:EW];
              wire [EW-1:0] high = prior[(i+D)*EW+:EW];
              wire swap = (high[EW-1-:KW] < low[EW-1-:KW]);
              assign result[i*EW+:EW] = swap ? high : low;
              assign result[(i+D)*EW+:EW] = swap ? low : high;
            end else if (FULL_IN[i+D]) begin : g_up
              assign result[i*EW+:EW] = prior[(i+D)*EW+:EW];
              assign result[(i+D)*EW+:EW] = {EW{1'b0}};
            end else begin : g_keep
              assign result[i*EW+:EW] = prior[i*EW+:EW];
              assign result[(i+D)*EW+:EW] = {EW{1'b0}};
            end
          end
        end
      end

      // PIPELINE
      if (CLOSE) begin : g_reg
        reg [K*EW-1:0] value_reg;
        reg [K*EW-1:0] value_next;

        always @(*) begin
          value_next = result;
        end

        always @(posedge clk) begin
          value_reg <= value_next;
        end

        assign value = value_reg;
      end else begin : g_wire
        assign value = result;
      end
    end
  endgenerate

  assign entry_o = g_stage[NS-1].value[NO*EW-1:0];

  generate
    if (NO < K) begin : g_tail
      wire unused_tail = ^g_stage[NS-1].value[K*EW-1:NO*EW];
    end
  endgenerate

endmodule
