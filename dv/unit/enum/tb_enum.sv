`include "hl_defs.vh"
`include "hl_enum.vh"

module tb_enum;

  localparam int Seed = 7741;
  localparam int Random = 24000;
  localparam int MaxChildren = 16;
  localparam int LevelLat = `HL_ENUM_LEVEL_LAT;
  localparam longint BMax = (longint'(1) << (`HL_B_W - 1)) - 1;
  localparam longint RdiagMax = (longint'(1) << `HL_RDIAG_W) - 1;
  localparam longint DqMax = (longint'(1) << `HL_DQ_W) - 1;
  localparam longint Lim = longint'(1) << `HL_ENUM_LIM_W;
  localparam longint Edge = (DqMax << 6) - 32;  // smallest distance with the largest dq

  typedef struct {
    longint b_re;
    longint b_im;
    longint g;
    int     code;
    bit     presel;
    int     count;  // children that exist, up to MaxChildren
    longint part[MaxChildren];
    int     m_i[MaxChildren];
    int     m_q[MaxChildren];
    int     count_full;  // the same without preselection
    longint part_full[MaxChildren];
    int     m_i_full[MaxChildren];
    int     m_q_full[MaxChildren];
  } parent_t;

  parent_t parents[$];

  // CLOCK AND DUTS
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic [  `HL_G_W-1:0] g;
  logic [`HL_MOD_W-1:0] mod;
  logic [  `HL_B_W-1:0] b_re;
  logic [  `HL_B_W-1:0] b_im;
  logic                 presel;
  wire  [`HL_ELV_W-1:0] level;

  hl_enum_level u_level (
      .clk    (clk),
      .g_i    (g),
      .mod_i  (mod),
      .level_o(level)
  );

  bind hl_enum hl_enum_checker #(.CHILDREN(CHILDREN)) u_enum_checker (
      .clk   (clk),
      .live_o(live_o),
      .part_o(part_o),
      .sym_o (sym_o)
  );

  wire [ 4-1:0] live4;
  wire [ 4*`HL_PART_W-1:0] part4;
  wire [ 4*`HL_SYM_W-1:0] sym4;
  wire [ 8-1:0] live8;
  wire [ 8*`HL_PART_W-1:0] part8;
  wire [ 8*`HL_SYM_W-1:0] sym8;
  wire [12-1:0] live12;
  wire [12*`HL_PART_W-1:0] part12;
  wire [12*`HL_SYM_W-1:0] sym12;
  wire [16-1:0] live16;
  wire [16*`HL_PART_W-1:0] part16;
  wire [16*`HL_SYM_W-1:0] sym16;

  hl_enum #(.CHILDREN(4)) u_enum4 (
      .clk(clk), .b_re_i(b_re), .b_im_i(b_im), .level_i(level), .presel_i(presel),
      .live_o(live4), .part_o(part4), .sym_o(sym4));
  hl_enum #(.CHILDREN(8)) u_enum8 (
      .clk(clk), .b_re_i(b_re), .b_im_i(b_im), .level_i(level), .presel_i(presel),
      .live_o(live8), .part_o(part8), .sym_o(sym8));
  hl_enum #(.CHILDREN(12)) u_enum12 (
      .clk(clk), .b_re_i(b_re), .b_im_i(b_im), .level_i(level), .presel_i(presel),
      .live_o(live12), .part_o(part12), .sym_o(sym12));
  hl_enum #(.CHILDREN(16)) u_enum16 (
      .clk(clk), .b_re_i(b_re), .b_im_i(b_im), .level_i(level), .presel_i(presel),
      .live_o(live16), .part_o(part16), .sym_o(sym16));

  // Without preselection the flag must have no effect, so it gets the same
  // stimulus as above.
  wire [ 4-1:0] live4_full;
  wire [ 4*`HL_PART_W-1:0] part4_full;
  wire [ 4*`HL_SYM_W-1:0] sym4_full;
  wire [16-1:0] live16_full;
  wire [16*`HL_PART_W-1:0] part16_full;
  wire [16*`HL_SYM_W-1:0] sym16_full;

  hl_enum #(.CHILDREN(4), .PRESEL(0)) u_enum4_full (
      .clk(clk), .b_re_i(b_re), .b_im_i(b_im), .level_i(level), .presel_i(presel),
      .live_o(live4_full), .part_o(part4_full), .sym_o(sym4_full));
  hl_enum #(.CHILDREN(16), .PRESEL(0)) u_enum16_full (
      .clk(clk), .b_re_i(b_re), .b_im_i(b_im), .level_i(level), .presel_i(presel),
      .live_o(live16_full), .part_o(part16_full), .sym_o(sym16_full));

  // REFERENCE
  // Every point of the level is scored from the formulas, each axis is
  // ranked by (d, L), and the kept points are sorted on the packed key
  // (partial, rectangle, I rank, Q rank). The preselection signs are those
  // of the residual, zero counting as positive.
  function automatic int pam(int code);
    return (code == 0) ? 2 : (1 << code);
  endfunction

  function automatic longint scale_a(int code);
    case (code)
      0: return 65536;
      1: return 46341;
      2: return 20724;
      3: return 10112;
      4: return 5026;
      5: return 2510;
      default: return 1254;
    endcase
  endfunction

  // Largest g of a modulation, from the largest rdiag
  function automatic longint g_max(int code);
    return (RdiagMax * scale_a(code) + 512) >>> 10;
  endfunction

  function automatic longint distance(longint bp, longint gg, longint lv);
    longint d = (bp <<< 6) - gg * lv;
    return (d < 0) ? -d : d;
  endfunction

  function automatic longint term(longint bp, longint gg, longint lv);
    longint dq = (distance(bp, gg, lv) + 32) >>> 6;
    if (dq > DqMax) dq = DqMax;
    return (dq * dq + 128) >>> 8;
  endfunction

  function automatic void rank_axis(longint bp, longint gg, int size, bit single, output int rank[64],
                                    output int level_of[64]);
    longint keys[$];
    for (int m = 0; m < size; m++) keys.push_back((distance(bp, gg, single ? 0 : 2 * m - size + 1) << 7) | m);
    keys.sort();
    foreach (keys[n]) begin
      rank[int'(keys[n] & 127)] = n;
      level_of[n] = int'(keys[n] & 127);
    end
  endfunction

  function automatic void expect_children(ref parent_t p);
    int     size = pam(p.code);
    int     q_size = (p.code == 0) ? 1 : size;
    int     rank_i[64];
    int     rank_q[64];
    int     by_rank_i[64];
    int     by_rank_q[64];
    longint keys[$];
    longint li;
    longint lq;
    longint part;
    int     rect;
    bit     neg_re = p.b_re < 0;
    bit     neg_im = p.b_im < 0;
    rank_axis(p.b_re, p.g, size, 1'b0, rank_i, by_rank_i);
    rank_axis(p.b_im, p.g, q_size, p.code == 0, rank_q, by_rank_q);
    for (int mi = 0; mi < size; mi++) begin
      for (int mq = 0; mq < q_size; mq++) begin
        li = 2 * mi - size + 1;
        lq = (p.code == 0) ? 0 : 2 * mq - size + 1;
        rect = 0;
        if (p.presel && p.code != 0 && ((li < 0) != neg_re)) rect = ((lq < 0) == neg_im) ? 1 : -1;
        if (rect < 0) continue;
        part = term(p.b_re, p.g, li) + term(p.b_im, p.g, lq);
        keys.push_back((part << 13) | (longint'(rect) << 12) | longint'(rank_i[mi] << 6) | longint'(rank_q[mq]));
      end
    end
    keys.sort();
    p.count = (keys.size() < MaxChildren) ? keys.size() : MaxChildren;
    for (int n = 0; n < MaxChildren; n++) begin
      p.part[n] = (n < p.count) ? (keys[n] >>> 13) : 0;
      p.m_i[n] = (n < p.count) ? by_rank_i[int'((keys[n] >> 6) & 63)] : 0;
      p.m_q[n] = (n < p.count) ? by_rank_q[int'(keys[n] & 63)] : 0;
    end
  endfunction

  int model_checked = 0;
  int model_diffs = 0;

  function automatic void check_model(parent_t p);
    longint part[$];
    int     m_i[$];
    int     m_q[$];
    bit     same;
    hl_model_pkg::tree_children(p.b_re, p.b_im, p.g, p.code, p.presel, p.b_re < 0, p.b_im < 0,
                                MaxChildren, part, m_i, m_q);
    model_checked++;
    same = (part.size() == p.count);
    for (int n = 0; n < p.count && same; n++)
      same = (part[n] == p.part[n]) && (m_i[n] == p.m_i[n]) && (m_q[n] == p.m_q[n]);
    if (!same) begin
      model_diffs++;
      if (model_diffs <= 5)
        $display("MODEL DIFF b %0d %0d g %0d code %0d presel %0d: model %0d children, bench %0d",
                 p.b_re, p.b_im, p.g, p.code, p.presel, part.size(), p.count);
    end
  endfunction

  // STIMULUS
  function automatic longint clip_b(longint v);
    if (v > BMax) return BMax;
    if (v < -BMax) return -BMax;
    return v;
  endfunction

  function automatic longint span_rand(longint low, longint high);
    longint r = {$urandom, $urandom};
    if (r < 0) r = -r;
    return low + r % (high - low + 1);
  endfunction

  function automatic longint pick_g(int code);
    int     roll = $urandom_range(99);
    longint top = g_max(code);
    longint gg;
    if (roll < 5) gg = 0;
    else if (roll < 15) gg = $urandom_range(3, 1);
    else if (roll < 25) gg = $urandom_range(64, 4);
    else if (roll < 45) gg = span_rand(65, 65536);
    else if (roll < 70) gg = span_rand(65536, 4 * Lim);
    else if (roll < 80) gg = Lim + span_rand(-64, 64);
    else if (roll < 95) gg = span_rand(4 * Lim, top);
    else gg = top;
    return (gg > top) ? top : gg;
  endfunction

  function automatic longint pick_b(longint gg, int size);
    int     roll = $urandom_range(99);
    longint span = ((gg * (size + 2)) >>> 6) + 16;
    longint lv = 2 * $urandom_range(size - 1) - size + 1;
    longint k;
    if (span > BMax) span = BMax;
    if (roll < 35) return clip_b(span_rand(-span, span));
    if (roll < 45) return clip_b(span_rand(-BMax, BMax));
    if (roll < 65) begin
      k = longint'($urandom_range(2 * size + 4)) - size - 2;
      return clip_b(((gg * k) >>> 6) + longint'($urandom_range(4)) - 2);
    end
    if (roll < 75) begin
      k = ($urandom_range(1)) ? Edge : -Edge;
      return clip_b(((gg * lv + k) >>> 6) + longint'($urandom_range(2)) - 1);
    end
    if (roll < 80) return 0;
    if (roll < 85) return ($urandom_range(1)) ? BMax : -BMax;
    return clip_b(longint'($urandom_range(256)) - 128);
  endfunction

  function automatic parent_t make_parent(int code, longint gg, longint br, longint bi, bit ps);
    parent_t p;
    parent_t full;
    p.code = code;
    p.g = gg;
    p.b_re = br;
    p.b_im = bi;
    p.presel = ps;
    expect_children(p);
    full = p;
    full.presel = 1'b0;
    expect_children(full);
    p.count_full = full.count;
    p.part_full = full.part;
    p.m_i_full = full.m_i;
    p.m_q_full = full.m_q;
    return p;
  endfunction

  function automatic parent_t random_parent();
    int     code = $urandom_range(6);
    longint gg = pick_g(code);
    return make_parent(code, gg, pick_b(gg, pam(code)), pick_b(gg, pam(code)), $urandom_range(1));
  endfunction

  // CHECKS
  int errors = 0;
  int checked[6] = '{0, 0, 0, 0, 0, 0};

  task automatic check_one(int which, int children, int index, logic [15:0] live,
                           logic [16*`HL_PART_W-1:0] part, logic [16*`HL_SYM_W-1:0] sym,
                           bit full = 1'b0);
    parent_t p = parents[index];
    bit      bad = 1'b0;
    if (full) begin
      p.presel = 1'b0;
      p.count = p.count_full;
      p.part = p.part_full;
      p.m_i = p.m_i_full;
      p.m_q = p.m_q_full;
    end
    for (int n = 0; n < children; n++) begin
      bit     want_live = (n < p.count);
      longint want_part = want_live ? p.part[n] : 0;
      int     want_sym = want_live ? (p.m_q[n] << 6) | p.m_i[n] : 0;
      if (live[n] !== want_live || part[n*`HL_PART_W+:`HL_PART_W] !== want_part[`HL_PART_W-1:0] ||
          sym[n*`HL_SYM_W+:`HL_SYM_W] !== want_sym[`HL_SYM_W-1:0]) begin
        bad = 1'b1;
        if (errors < 20)
          $display("ERROR C=%0d%s parent %0d (b %0d %0d g %0d code %0d presel %0d) child %0d: want live %0d part %0d m %0d/%0d, got live %0d part %0d m %0d/%0d",
                   children, full ? " PRESEL=0" : "", index, p.b_re, p.b_im, p.g, p.code, p.presel, n,
                   want_live, want_part, p.m_i[n], p.m_q[n], live[n],
                   part[n*`HL_PART_W+:`HL_PART_W], sym[n*`HL_SYM_W+:6], sym[n*`HL_SYM_W+6+:6]);
      end
    end
    if (bad) errors++;
    checked[which]++;
  endtask

  // DIRECTED SET
  // Spacings around the limit of the distance operands and the largest g
  // of each modulation, residuals on levels, midpoints, the edges of the
  // largest dq and the residual limits.
  task automatic add_directed();
    longint gs[$];
    longint offsets[$];
    for (int code = 0; code <= 6; code++) begin
      gs = '{0, 1, 2, 3, 7, 8, 63, 64, 100, 4096, 12000, Lim - 1, Lim, Lim + 1, 2 * Lim, g_max(code) - 1,
             g_max(code)};
      foreach (gs[gi]) begin
        offsets.delete();
        offsets.push_back(0);
        offsets.push_back(BMax);
        offsets.push_back(-BMax);
        for (int k = -pam(code) - 1; k <= pam(code) + 1; k += (code >= 4) ? 5 : 1) begin
          offsets.push_back((gs[gi] * k) >>> 6);
          offsets.push_back(((gs[gi] * k) >>> 6) + 1);
          offsets.push_back(((gs[gi] * k) >>> 6) - 1);
        end
        offsets.push_back((gs[gi] + Edge) >>> 6);
        offsets.push_back(-((gs[gi] + Edge) >>> 6));
        offsets.push_back((gs[gi] * (pam(code) - 1) + Edge) >>> 6);
        offsets.push_back(((gs[gi] * (pam(code) - 1) + Edge) >>> 6) + 1);
        for (int s = 0; s < 4; s++) begin
          foreach (offsets[oi]) begin
            longint other = offsets[$urandom_range(offsets.size() - 1)];
            if (s[1]) other = -other;
            parents.push_back(make_parent(code, gs[gi], clip_b(offsets[oi]), clip_b(other), s[0]));
          end
        end
      end
    end
  endtask

  // Equal terms on one side of the residual come with g of up to a few
  // dozen codes, where neighbouring levels round to one dq, and equal
  // distances with g a multiple of 32. Sweep those densely, around the
  // centre and around both edges.
  task automatic add_tiny_g();
    longint centre;
    longint tiny[$] = '{1, 2, 3, 32, 64};
    for (int code = 3; code <= 6; code++) begin
      foreach (tiny[n]) begin
        for (int side = -1; side <= 1; side++) begin
          centre = (side * tiny[n] * (pam(code) - 1)) >>> 6;
          for (longint off = -150; off <= 150; off++) begin
            parents.push_back(make_parent(code, tiny[n], centre + off,
                                          longint'($urandom_range(300)) - 150 + centre,
                                          $urandom_range(1)));
          end
        end
      end
    end
  endtask

  // Every dq from 0 to the largest and one past it goes through both axes
  // once. With BPSK and its largest g, the level +1 lies at b_re = BMax and
  // the Q level at zero, so their dq are BMax - b_re and |b_im|.
  task automatic add_term_sweep();
    longint d_im;
    for (longint d = 0; d <= DqMax + 1; d++) begin
      d_im = (d * 7919) % (DqMax + 2);
      parents.push_back(make_parent(0, g_max(0), BMax - d, (d % 2) ? d_im : -d_im, $urandom_range(1)));
    end
  endtask

  // RUN
  initial begin
    int total;
    int lat_root = `HL_ENUM_ROOT_LAT;
    int lat_leaf = `HL_ENUM_LAT;
    process::self().srandom(Seed);

    add_directed();
    add_tiny_g();
    add_term_sweep();
    for (int n = 0; n < Random; n++) parents.push_back(random_parent());
    total = parents.size();
    foreach (parents[n]) begin
      parent_t full;
      full = parents[n];
      full.presel = 1'b0;
      full.count = full.count_full;
      full.part = full.part_full;
      full.m_i = full.m_i_full;
      full.m_q = full.m_q_full;
      check_model(parents[n]);
      check_model(full);
    end

    g = '0;
    mod = '0;
    b_re = '0;
    b_im = '0;
    presel = 1'b0;

    for (int t = -LevelLat; t < total + lat_root + 1; t++) begin
      @(negedge clk);
      if (t - lat_leaf >= 0 && t - lat_leaf < total) begin
        check_one(0, 4, t - lat_leaf, 16'(live4), (16*`HL_PART_W)'(part4), (16*`HL_SYM_W)'(sym4));
        check_one(4, 4, t - lat_leaf, 16'(live4_full), (16*`HL_PART_W)'(part4_full),
                  (16*`HL_SYM_W)'(sym4_full), 1'b1);
      end
      if (t - lat_root >= 0 && t - lat_root < total) begin
        check_one(1, 8, t - lat_root, 16'(live8), (16*`HL_PART_W)'(part8), (16*`HL_SYM_W)'(sym8));
        check_one(2, 12, t - lat_root, 16'(live12), (16*`HL_PART_W)'(part12), (16*`HL_SYM_W)'(sym12));
        check_one(3, 16, t - lat_root, 16'(live16), part16, sym16);
        check_one(5, 16, t - lat_root, 16'(live16_full), part16_full, sym16_full, 1'b1);
      end
      if (t + LevelLat < total) begin
        g = parents[t+LevelLat].g[`HL_G_W-1:0];
        mod = parents[t+LevelLat].code[`HL_MOD_W-1:0];
      end else begin
        mod = `HL_MOD_W'($urandom_range(6));
        g = `HL_G_W'(span_rand(0, g_max(int'(mod))));
      end
      if (t < 0) begin
        b_re = '0;
        b_im = '0;
      end else if (t < total) begin
        b_re = parents[t].b_re[`HL_B_W-1:0];
        b_im = parents[t].b_im[`HL_B_W-1:0];
        presel = parents[t].presel;
      end else begin
        b_re = `HL_B_W'($urandom);
        b_im = `HL_B_W'($urandom);
        presel = 1'($urandom);
      end
    end

    $display("FIGURE enum parents %0d checked C4 %0d C8 %0d C12 %0d C16 %0d model %0d model_diffs %0d",
             total, checked[0], checked[1], checked[2], checked[3], model_checked, model_diffs);
    $display("FIGURE enum without preselection checked C4 %0d C16 %0d", checked[4], checked[5]);
    if (errors == 0 && model_diffs == 0 && checked[0] == total && checked[3] == total &&
        checked[4] == total && checked[5] == total)
      $display("RESULT: PASS");
    else
      $display("RESULT: FAIL %0d parents wrong, %0d model disagreements", errors, model_diffs);
    $finish;
  end

endmodule
