`include "hl_defs.vh"
`include "tb_lane_ports.svh"

module tb_csi_lane #(
    parameter int BANK_TONES = 2048,
    parameter int MAX_STREAMS = 4,
    parameter int MAX_RX = 4,
    parameter int SEED = 1
) (
    `TB_LANE_PORTS
);

  typedef struct {
    logic [127:0] data;
    logic [35:0]  user;
    logic         last;
    int           gap;
  } beat_t;

  typedef struct {
    bit           is_real;
    bit           last;
    int           tone;
    bit           bank;
    int           nss_m1;
    int           nrx_m1;
    logic [511:0] h;
    int           exponent;
    int           sigma;
    bit           clamp;
    int           nshift;
    int           sn;
    longint       cycle;
  } bundle_t;

  // DUT
  logic         rst_n;
  logic         s_csi_tvalid;
  logic         s_csi_tready;
  logic [127:0] s_csi_tdata;
  logic [ 35:0] s_csi_tuser;
  logic         s_csi_tlast;
  logic         claim_ok;
  logic         claim_bank;
  logic         claim;
  logic [  1:0] claim_nss_m1;
  logic [  1:0] claim_nrx_m1;
  logic [  3:0] claim_set;
  logic         discard;
  logic         tone_valid;
  logic         tone_real;
  logic         tone_last;
  logic [ 10:0] tone_index;
  logic         tone_bank;
  logic [511:0] tone_h;
  logic [  3:0] tone_exp;
  logic [ 16:0] tone_sigma;
  logic [  3:0] tone_nshift;
  logic [ 16:0] tone_sn;
  logic         tone_clamp;
  logic [  1:0] tone_nss_m1;
  logic [  1:0] tone_nrx_m1;
  logic         ev_range;
  logic         ev_tone;
  logic         ev_frame;
  logic         ev_nrx;
  logic         ev_clamp;
  logic         ev_geom;

  hl_csi #(
      .BANK_TONES (BANK_TONES),
      .MAX_STREAMS(MAX_STREAMS),
      .MAX_RX     (MAX_RX)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_csi_tvalid  (s_csi_tvalid),
      .s_csi_tready  (s_csi_tready),
      .s_csi_tdata   (s_csi_tdata),
      .s_csi_tuser   (s_csi_tuser),
      .s_csi_tlast   (s_csi_tlast),
      .claim_ok_i    (claim_ok),
      .claim_bank_i  (claim_bank),
      .claim_o       (claim),
      .claim_nss_m1_o(claim_nss_m1),
      .claim_nrx_m1_o(claim_nrx_m1),
      .claim_set_o   (claim_set),
      .discard_o     (discard),
      .tone_valid_o  (tone_valid),
      .tone_real_o   (tone_real),
      .tone_last_o   (tone_last),
      .tone_index_o  (tone_index),
      .tone_bank_o   (tone_bank),
      .tone_h_o      (tone_h),
      .tone_exp_o    (tone_exp),
      .tone_sigma_o  (tone_sigma),
      .tone_nshift_o (tone_nshift),
      .tone_sn_o     (tone_sn),
      .tone_clamp_o  (tone_clamp),
      .tone_nss_m1_o (tone_nss_m1),
      .tone_nrx_m1_o (tone_nrx_m1),
      .ev_range_o    (ev_range),
      .ev_tone_o     (ev_tone),
      .ev_frame_o    (ev_frame),
      .ev_nrx_o      (ev_nrx),
      .ev_clamp_o    (ev_clamp),
      .ev_geom_o     (ev_geom)
  );

  // RANDOM SOURCE
  localparam int unsigned RngSalt = 1;
`include "tb_rng.svh"

  // STIMULUS
  beat_t stim[$];
  int claim_block = 0;  // cycles claim_ok stays low when a set starts
  int claim_mode = 0;  // 0 always high, 1 random

  function automatic logic [35:0] user_word(int tone, int nvar, int nss_m1, int nrx_m1, int set,
                                            bit discard);
    logic [35:0] u;
    u = '0;
    u[`HL_CSI_TONE_LSB+:11] = tone[10:0];
    u[`HL_CSI_NVAR_LSB+:16] = nvar[15:0];
    u[`HL_CSI_NSS_LSB+:2] = nss_m1[1:0];
    u[`HL_CSI_NRX_LSB+:2] = nrx_m1[1:0];
    u[`HL_CSI_SET_LSB+:4] = set[3:0];
    u[`HL_CSI_DISCARD_BIT] = discard;
    return u;
  endfunction

  function automatic logic [15:0] sample (int mode);
    int shift;
    case (mode)
      0: return 16'(rnd());
      1: begin
        shift = below(16);
        return 16'($signed(16'(rnd())) >>> shift);
      end
      2: return 16'h0000;
      3: begin
        case (below(
            8
        ))
          0: return 16'h8000;
          1: return 16'h7FFF;
          2: return 16'h4000;
          3: return 16'hC000;
          4: return 16'h3FFF;
          5: return 16'hFFFF;
          6: return 16'h0001;
          default: return 16'h8001;
        endcase
      end
      default: return 16'(rnd() & 16'h0007);
    endcase
  endfunction

  function automatic logic [127:0] column(int mode);
    logic [127:0] d;
    for (int k = 0; k < 8; k++) d[16*k+:16] = sample (mode);
    return d;
  endfunction

  function automatic int random_nvar();
    case (below(
        6
    ))
      0: return 0;
      1: return 16'h0FFF;
      2: return {4'(below(16)), 12'h001};
      3: return {4'(below(4)), 12'hFFF};
      default: return int'(rnd() & 16'hFFFF);
    endcase
  endfunction

  function automatic void push(logic [127:0] d, logic [35:0] u, logic l, int gap);
    beat_t b;
    b.data = d;
    b.user = u;
    b.last = l;
    b.gap  = gap;
    stim.push_back(b);
  endfunction

  // one set of whole tones
  function automatic void add_set(int tones, int nss_m1, int nrx_m1, int set, bit discard,
                                  int gap_mode, int data_mode, int first_tone);
    int tone;
    int nvar;
    int gap;
    tone = first_tone;
    for (int t = 0; t < tones; t++) begin
      nvar = random_nvar();
      for (int c = 0; c <= nss_m1; c++) begin
        gap = gap_mode == 0 ? 0 : (below(4) == 0 ? below(7) : 0);
        push(column(data_mode < 0 ? below(5) : data_mode), user_word(
             tone,
             c == 0 ? nvar : int'(rnd() & 16'hFFFF),
             nss_m1,
             nrx_m1,
             set,
             c == 0 && t == 0 ? discard : bit'(below(
                 2))
             ), t == tones - 1 && c == nss_m1, gap);
      end
      tone = (tone + 1 + below(3)) % BANK_TONES;
    end
  endfunction

  // A one-entry tone of exponent e and noise variance (mant, nexp), so N = mant << (20 + 2e - nexp)
  function automatic void add_noise_parts(int mant, int e, int nexp, int tone, bit last);
    logic [127:0] d;
    d = '0;
    d[15:0] = e == 15 ? 16'h0 : 16'(16'h4000 >> e);
    push(d, user_word(tone % BANK_TONES, {4'(nexp), 12'(mant)}, 0, 0, 14, 0), last, 0);
  endfunction

  // the same with N = mant << shift, for shift 5 to 50
  function automatic void add_noise(int mant, int shift, int tone, bit last);
    int e;
    e = shift > 20 ? (shift - 19) / 2 : 0;
    add_noise_parts(mant, e, 20 + 2 * e - shift, tone, last);
  endfunction

  // MODEL
  bit m_live;
  bit m_open;
  int m_nss_m1;
  int m_nrx_m1;
  int m_set;
  bit m_fits;
  bit m_bank;
  bit m_tone_open;
  int m_col;
  int m_tone;
  int m_nvar;
  logic [127:0] m_cols[4];
  longint m_last_first = -100;
  longint m_last_emit = -100;
  bundle_t expected[$];
  logic [4:0] ev_expected;  // range, tone, frame, nrx, geometry for the next cycle

  function automatic bit fits(logic [35:0] u);
    return int'(u[`HL_CSI_NSS_LSB+:2]) < MAX_STREAMS && int'(u[`HL_CSI_NRX_LSB+:2]) < MAX_RX;
  endfunction

  function automatic int signed_part(logic [15:0] v);
    int x;
    x = int'($signed(v));
    if (x == -32768) x = -32767;
    return x;
  endfunction

`include "tb_root_floor.svh"

  function automatic void normalize(ref bundle_t b, input int nss_m1, input int nrx_m1,
                                    input int nvar);
    int peak;
    int e;
    int v;
    int mant;
    int nexp;
    longint n;
    peak = 0;
    for (int c = 0; c <= nss_m1; c++)
    for (int r = 0; r <= nrx_m1; r++)
    for (int h = 0; h < 2; h++) begin
      v = signed_part(m_cols[c][32*r+16*h+:16]);
      if (v < 0) v = -v;
      if (v > peak) peak = v;
    end
    if (peak == 0) e = 15;
    else begin
      e = 0;
      while ((peak << e) < 16384) e++;
    end
    b.h = '0;
    for (int c = 0; c <= nss_m1; c++)
    for (int r = 0; r <= nrx_m1; r++)
    for (int h = 0; h < 2; h++) begin
      v = signed_part(m_cols[c][32*r+16*h+:16]) * (1 << e);
      b.h[(4*c+r)*32+16*h+:16] = v[15:0];
    end
    b.exponent = e;
    mant = nvar & 12'hFFF;
    nexp = (nvar >> 12) & 4'hF;
    n = longint'(mant) << (20 + 2 * e - nexp);
    noise_expected(n, b.sigma, b.clamp, b.nshift, b.sn);
  endfunction

  // state that decides the presented beat
  bit p_set_first;
  bit p_tone_first;
  bit p_completes;
  bit p_emit;
  bit p_in_range;
  bit p_fits;

  function automatic void classify(logic [35:0] u, logic l);
    int tone;
    int nss_m1;
    tone = int'(u[`HL_CSI_TONE_LSB+:11]);
    p_set_first = !m_open;
    nss_m1 = p_set_first ? int'(u[`HL_CSI_NSS_LSB+:2]) : m_nss_m1;
    p_tone_first = p_set_first || !m_tone_open || tone != m_tone;
    p_completes = (p_tone_first ? 0 : m_col) == nss_m1;
    p_in_range = tone < BANK_TONES;
    p_fits = p_set_first ? fits(u) : m_fits;
    p_emit = (p_completes && p_in_range && p_fits) || l;
  endfunction

  function automatic void model_beat(logic [127:0] d, logic [35:0] u, logic l, bit bank,
                                     longint cycle);
    int tone;
    int u_nss;
    int u_nrx;
    int u_set;
    int col;
    bit tone_change;
    bundle_t b;
    tone  = int'(u[`HL_CSI_TONE_LSB+:11]);
    u_nss = int'(u[`HL_CSI_NSS_LSB+:2]);
    u_nrx = int'(u[`HL_CSI_NRX_LSB+:2]);
    u_set = int'(u[`HL_CSI_SET_LSB+:4]);
    classify(u, l);
    tone_change = m_tone_open && tone != m_tone;

    ev_expected[0] = !p_in_range;
    ev_expected[1] = !p_set_first && tone_change;
    ev_expected[2] = (l && !p_completes) ||
        (!p_set_first && (u_nss != m_nss_m1 || u_nrx != m_nrx_m1 || u_set != m_set));
    ev_expected[3] = p_set_first && u_nrx < u_nss;
    ev_expected[4] = p_set_first && !p_fits;

    if (p_set_first) begin
      m_nss_m1 = u_nss;
      m_nrx_m1 = u_nrx;
      m_set = u_set;
      m_fits = p_fits;
      m_bank = bank;
    end
    if (p_tone_first) begin
      m_nvar = int'(u[`HL_CSI_NVAR_LSB+:16]);
      m_tone = tone;
      m_col = 0;
      m_last_first = cycle;
    end
    col = m_col;
    m_cols[col] = d;

    if (p_emit) begin
      b.is_real = p_completes && p_in_range && p_fits;
      b.last = l;
      b.tone = tone;
      b.bank = m_bank;
      b.nss_m1 = m_nss_m1;
      b.nrx_m1 = m_nrx_m1;
      b.cycle = cycle;
      if (b.is_real) normalize(b, m_nss_m1, m_nrx_m1, m_nvar);
      expected.push_back(b);
      m_last_emit = cycle;
    end

    m_open = !l;
    m_tone_open = !(l || p_completes);
    m_col = col + 1;
  endfunction

  function automatic void model_reset();
    m_open = 0;
    m_tone_open = 0;
    m_col = 0;
    m_last_first = -100;
    m_last_emit = -100;
    expected.delete();
    ev_expected = '0;
  endfunction

  // CHECKS
  longint cycle = 0;
  int latency = -1;
  longint last_tone_valid = -100;
  int bundles_seen = 0;
  int real_seen = 0;
  int clamp_seen = 0;
  int accepted = 0;
  bit accepted_now = 0;
  longint first_accept = -1;
  longint last_accept = -1;
  int event_count[5] = '{0, 0, 0, 0, 0};
  int nshift_count[13];

  task automatic fail(string what);
    errors++;
    if (errors <= 20)
      $display("ERROR lane %0d/%0d/%0d cycle %0d: %s", BANK_TONES, MAX_STREAMS, MAX_RX, cycle, what);
  endtask

  // Outputs and the presented beat are checked mid-cycle, after the drive at the rising edge.
  always @(negedge clk) begin
    bit exp_ready;
    bit exp_discard;
    cycle++;
    accepted_now = 0;

    if (!rst_n || !m_live) begin
      if (s_csi_tready) fail("tready high in reset or the cycle after");
      if (discard) fail("discard high in reset");
      if (claim) fail("claim in reset");
    end else if (s_csi_tvalid) begin
      classify(s_csi_tuser, s_csi_tlast);
      exp_ready = (!p_set_first || claim_ok) && (!p_tone_first || cycle - m_last_first >= 4) &&
          (!p_emit || cycle - m_last_emit >= 4);
      exp_discard = p_set_first && s_csi_tuser[`HL_CSI_DISCARD_BIT];
      if (s_csi_tready !== exp_ready)
        fail($sformatf("tready %0b expected %0b", s_csi_tready, exp_ready));
      if (discard !== exp_discard)
        fail($sformatf("discard %0b expected %0b", discard, exp_discard));
      if (claim !== (s_csi_tready && p_set_first)) fail("claim pulse");
      if (claim && (claim_nss_m1 != s_csi_tuser[`HL_CSI_NSS_LSB+:2] ||
                    claim_nrx_m1 != s_csi_tuser[`HL_CSI_NRX_LSB+:2] ||
                    claim_set != s_csi_tuser[`HL_CSI_SET_LSB+:4]))
        fail("claim fields");
    end else begin
      if (claim) fail("claim without a beat");
      if (discard) fail("discard without a beat");
    end

    // events of the beat taken one cycle earlier
    if ({ev_geom, ev_nrx, ev_frame, ev_tone, ev_range} !== ev_expected)
      fail($sformatf(
           "events %b expected %b", {ev_geom, ev_nrx, ev_frame, ev_tone, ev_range}, ev_expected));
    for (int k = 0; k < 5; k++) if (ev_expected[k]) event_count[k]++;
    ev_expected = '0;

    // bundles
    if (tone_valid) begin
      bundle_t b;
      if (cycle - last_tone_valid < 4) fail("bundles closer than four cycles");
      last_tone_valid = cycle;
      bundles_seen++;
      if (expected.size() == 0) fail("unexpected bundle");
      else begin
        b = expected.pop_front();
        if (latency < 0) latency = int'(cycle - b.cycle);
        else if (cycle - b.cycle != latency)
          fail($sformatf("latency %0d expected %0d", cycle - b.cycle, latency));
        if (tone_real !== b.is_real || tone_last !== b.last || tone_bank !== b.bank)
          fail($sformatf(
               "bundle flags real %0b last %0b bank %0b expected %0b %0b %0b",
               tone_real,
               tone_last,
               tone_bank,
               b.is_real,
               b.last,
               b.bank
               ));
        if (b.is_real) begin
          real_seen++;
          if (tone_index != b.tone[10:0]) fail("tone index");
          if (tone_nss_m1 != b.nss_m1[1:0] || tone_nrx_m1 != b.nrx_m1[1:0]) fail("geometry");
          if (tone_h !== b.h) fail($sformatf("h %h expected %h", tone_h, b.h));
          if (tone_exp != b.exponent[3:0])
            fail($sformatf("exponent %0d expected %0d", tone_exp, b.exponent));
          if (tone_sigma != b.sigma[16:0] || tone_clamp != b.clamp)
            fail($sformatf(
                 "sigma %0d clamp %0b expected %0d %0b", tone_sigma, tone_clamp, b.sigma, b.clamp));
          if (tone_nshift != b.nshift[3:0] || tone_sn != b.sn[16:0])
            fail($sformatf(
                 "tone %0d nshift %0d sn %0d expected %0d %0d",
                 b.tone,
                 tone_nshift,
                 tone_sn,
                 b.nshift,
                 b.sn
                 ));
          if (!b.clamp) nshift_count[b.nshift]++;
          if (ev_clamp !== b.clamp) fail("clamp event");
          if (b.clamp) clamp_seen++;
        end else if (ev_clamp) fail("clamp event on a closing bundle");
      end
    end else if (ev_clamp) fail("clamp event without a bundle");

    if (rst_n && m_live && s_csi_tvalid && s_csi_tready) begin
      model_beat(s_csi_tdata, s_csi_tuser, s_csi_tlast, claim_bank, cycle);
      accepted++;
      accepted_now = 1;
      if (first_accept < 0) first_accept = cycle;
      last_accept = cycle;
    end
    m_live = rst_n;
  end

  // claim_ok and claim_bank
  int claim_low = 0;
  always @(posedge clk) begin
    #1;
    claim_bank <= bit'(rnd() & 1);
    if (claim_low > 0) begin
      claim_low--;
      claim_ok <= 0;
    end else if (claim_mode == 1) claim_ok <= below(4) != 0;
    else claim_ok <= 1;
  end

  // DRIVER
  task automatic run_stim(int limit);
    longint start;
    while (stim.size() > 0) begin
      beat_t b;
      b = stim.pop_front();
      repeat (b.gap) begin
        s_csi_tvalid <= 0;
        s_csi_tdata  <= 'x;
        s_csi_tuser  <= 36'(rnd()) << 4;
        @(posedge clk);
        #1;
      end
      if (!m_open && claim_block > 0) claim_low = claim_block;
      s_csi_tvalid <= 1;
      s_csi_tdata  <= b.data;
      s_csi_tuser  <= b.user;
      s_csi_tlast  <= b.last;
      start = cycle;
      do begin
        @(posedge clk);
        #1;
        if (cycle - start > limit) begin
          fail("beat never taken");
          return;
        end
      end while (!accepted_now);
    end
    s_csi_tvalid <= 0;
  endtask

  task automatic drain();
    repeat (40) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d bundles missing", expected.size()));
    expected.delete();
  endtask

  task automatic do_reset(int cycles);
    #1;
    rst_n <= 0;
    @(posedge clk);
    #1;
    model_reset();
    repeat (cycles) @(posedge clk);
    #1;
    model_reset();
    rst_n <= 1;
    @(posedge clk);
    #1;
  endtask

  function automatic string size_tag();
    if (MAX_STREAMS == 4 && MAX_RX == 4) return "";
    return $sformatf("_s%0dr%0d", MAX_STREAMS, MAX_RX);
  endfunction

  // one back-to-back set must run at the spec rate
  task automatic rate_check(int nss_m1);
    int tones;
    int expected_cycles;
    tones = 12;
    add_set(tones, nss_m1, MAX_RX - 1, 5, 0, 0, 0, 100);
    first_accept = -1;
    run_stim(100);
    expected_cycles = 4 * (tones - 1) + nss_m1;
    $display("FIGURE csi_set_cycles_%0d%s_nss%0d %0d target %0d", BANK_TONES, size_tag(), nss_m1 + 1,
             last_accept - first_accept, expected_cycles);
    if (last_accept - first_accept != expected_cycles)
      fail($sformatf(
           "nss %0d set took %0d cycles, expected %0d",
           nss_m1 + 1,
           last_accept - first_accept,
           expected_cycles
           ));
    drain();
  endtask

  initial begin
    int nss;
    int nrx;
    int set;
    int tone;
    errors = 0;
    done = 0;
    s_csi_tvalid = 0;
    s_csi_tlast = 0;
    s_csi_tdata = '0;
    s_csi_tuser = '0;
    claim_ok = 1;
    claim_bank = 0;
    rst_n = 0;
    m_live = 0;
    model_reset();
    repeat (3) @(posedge clk);
    #1;
    rst_n <= 1;
    @(posedge clk);
    #1;

    // rate of whole sets, every nss
    for (int n = 0; n < 4; n++) rate_check(n);

    // every geometry and data kind
    set = 0;
    for (int n = 0; n < 4; n++)
    for (int r = 0; r < 4; r++)
    for (int mode = 0; mode < 5; mode++) begin
      add_set(3 + below(4), n, r, set, 0, below(2), mode, below(BANK_TONES));
      set = (set + 1) % 16;
    end
    run_stim(200);
    drain();

    // claim waits and discard
    claim_block = 12;
    for (int k = 0; k < 6; k++) add_set(2, below(4), 3, k, bit'(k & 1), 1, -1, below(BANK_TONES));
    run_stim(200);
    claim_block = 0;
    claim_mode  = 1;
    for (int k = 0; k < 10; k++) add_set(3, below(4), below(4), k, bit'(below(2)), 1, -1, 7);
    run_stim(200);
    claim_mode = 0;
    drain();

    // tone index changes inside a tone
    push(column(0), user_word(20, 16'h1234, 2, 3, 4, 0), 0, 0);
    push(column(0), user_word(20, 16'h1234, 2, 3, 4, 0), 0, 0);
    push(column(0), user_word(21, 16'h2345, 2, 3, 4, 0), 0, 0);
    push(column(0), user_word(21, 16'h2345, 2, 3, 4, 0), 0, 0);
    push(column(0), user_word(21, 16'h2345, 2, 3, 4, 0), 0, 0);
    push(column(0), user_word(22, 16'h0345, 2, 3, 4, 0), 0, 0);
    push(column(0), user_word(23, 16'h0345, 2, 3, 4, 0), 0, 0);
    push(column(0), user_word(23, 16'h0345, 2, 3, 4, 0), 0, 0);
    push(column(0), user_word(23, 16'h0345, 2, 3, 4, 0), 1, 0);
    run_stim(100);
    drain();

    // tlast inside a tone, after whole tones and alone
    push(column(0), user_word(30, 16'h1234, 3, 3, 6, 0), 0, 0);
    push(column(0), user_word(30, 16'h1234, 3, 3, 6, 0), 0, 0);
    push(column(0), user_word(30, 16'h1234, 3, 3, 6, 0), 0, 0);
    push(column(0), user_word(30, 16'h1234, 3, 3, 6, 0), 0, 0);
    push(column(0), user_word(31, 16'h1234, 3, 3, 6, 0), 0, 0);
    push(column(0), user_word(31, 16'h1234, 3, 3, 6, 0), 1, 0);
    push(column(0), user_word(40, 16'h1234, 1, 1, 7, 0), 1, 0);
    push(column(0), user_word(41, 16'h1234, 1, 1, 8, 0), 0, 0);
    push(column(0), user_word(41, 16'h1234, 1, 1, 8, 0), 0, 3);
    push(column(0), user_word(42, 16'h1234, 1, 1, 8, 0), 1, 0);
    run_stim(100);
    drain();

    // geometry and set id changes inside a set, nrx below nss
    push(column(0), user_word(50, 16'h2222, 1, 0, 9, 0), 0, 0);
    push(column(0), user_word(50, 16'h2222, 3, 0, 9, 0), 0, 0);
    push(column(0), user_word(51, 16'h2222, 1, 2, 9, 0), 0, 0);
    push(column(0), user_word(51, 16'h2222, 1, 0, 10, 1), 0, 0);
    push(column(0), user_word(52, 16'h2222, 1, 0, 9, 0), 0, 0);
    push(column(0), user_word(52, 16'h2222, 1, 0, 9, 0), 1, 0);
    run_stim(100);
    drain();

    // tone indices out of range
    if (BANK_TONES < 2048) begin
      push(column(0), user_word(BANK_TONES - 1, 16'h0100, 1, 3, 11, 0), 0, 0);
      push(column(0), user_word(BANK_TONES - 1, 16'h0100, 1, 3, 11, 0), 0, 0);
      push(column(0), user_word(BANK_TONES, 16'h0100, 1, 3, 11, 0), 0, 0);
      push(column(0), user_word(BANK_TONES, 16'h0100, 1, 3, 11, 0), 0, 0);
      push(column(0), user_word(2047, 16'h0100, 1, 3, 11, 0), 0, 0);
      push(column(0), user_word(2047, 16'h0100, 1, 3, 11, 0), 1, 0);
      push(column(0), user_word(0, 16'h0100, 0, 3, 12, 0), 0, 0);
      push(column(0), user_word(BANK_TONES + 5, 16'h0100, 0, 3, 12, 0), 1, 0);
      push(column(0), user_word(BANK_TONES + 9, 16'h0100, 0, 3, 13, 0), 1, 0);
      push(column(0), user_word(3, 16'h0100, 1, 3, 14, 0), 0, 0);
      push(column(0), user_word(BANK_TONES * 2, 16'h0100, 1, 3, 14, 0), 0, 0);
      push(column(0), user_word(BANK_TONES * 2, 16'h0100, 1, 3, 14, 0), 1, 0);
      run_stim(100);
      drain();
    end

    // sigma boundary: N = 2^34 - 2^22 stays, N = 2^34 clamps
    for (int e = 0; e < 16; e++) begin
      logic [127:0] d;
      d = '0;
      d[15:0] = e == 15 ? 16'h0 : 16'(16'h4000 >> e);
      push(d, user_word(60 + e, {4'(0), 12'hFFF}, 0, 0, 15, 0), 0, 0);
      push(d, user_word(80 + e, {4'(2 * e > 14 ? 2 * e - 14 : 0), 12'h001}, 0, 0, 15, 0), 0, 0);
      push(d, user_word(100 + e, {4'(e), 12'h800}, 0, 0, 15, 0), e == 15, 0);
    end
    run_stim(100);
    drain();

    // noise shift: zero noise, both sides of every power of two, the largest N below 2^34 and
    // clamped tones
    tone = 0;
    for (int shift = 5; shift <= 50; shift += 5) add_noise(0, shift, tone++, 0);
    for (int j = 5; j <= 37; j++) begin
      int low_shift;
      int high_shift;
      add_noise(1, j, tone++, 0);
      low_shift = j - 12 > 5 ? j - 12 : 5;
      if (j > 5) add_noise((1 << (j - low_shift)) - 1, low_shift, tone++, 0);
      high_shift = j - 11 > 5 ? j - 11 : 5;
      add_noise((1 << (j - high_shift)) + 1, high_shift, tone++, 0);
    end
    add_noise(12'hFFF, 22, tone++, 0);
    add_noise(12'hFFF, 50, tone++, 0);
    add_noise(12'h800, 23, tone++, 1);
    run_stim(100);
    drain();

    // every exponent and noise exponent with mantissas of several lengths
    for (int e = 0; e < 16; e++) begin
      for (int nexp = 0; nexp < 16; nexp++) begin
        int mants[8];
        mants = '{1, 3, 12'h7F, 12'h80, 12'h5A5, 12'h800, 12'hFFF, 0};
        mants[7] = int'(rnd() & 12'hFFF);
        foreach (mants[k]) add_noise_parts(mants[k], e, nexp, tone++, e == 15 && nexp == 15 && k == 7);
      end
    end
    run_stim(100);
    drain();

    // sets beyond the build limits between sets within them
    add_set(3, 3, 3, 2, 0, 0, 0, 400);
    add_set(2, MAX_STREAMS - 1, MAX_RX - 1, 3, 0, 0, 0, 410);
    add_set(2, 3, MAX_RX - 1, 4, 0, 1, 1, 420);
    add_set(2, MAX_STREAMS - 1, 3, 5, 0, 1, 1, 430);
    add_set(3, 0, 0, 6, 0, 0, 3, 440);
    push(column(0), user_word(450, 16'h0100, 3, 3, 7, 0), 0, 0);
    push(column(0), user_word(450, 16'h0100, 3, 3, 7, 0), 1, 0);
    run_stim(100);
    drain();

    // random framing mix with errors
    for (int k = 0; k < 300; k++) begin
      nss  = below(4);
      nrx  = below(4);
      tone = below(BANK_TONES + BANK_TONES / 8);
      for (int c = 0; c <= nss; c++) begin
        if (below(12) == 0) tone = below(BANK_TONES + BANK_TONES / 8);
        push(column(below(5)), user_word(
             tone,
             random_nvar(),
             below(
                 10
             ) == 0 ? below(
                 4
             ) : nss,
             below(
                 10
             ) == 0 ? below(
                 4
             ) : nrx,
             k % 16,
             bit'(below(
                 8) == 0)
             ), below(15) == 0 || (c == nss && below(4) == 0), below(3) == 0 ? below(6) : 0);
      end
    end
    push(column(0), user_word(0, 0, 0, 0, 0, 0), 1, 0);
    run_stim(200);
    drain();

    // reset inside a set and with bundles in flight
    add_set(6, 1, 1, 3, 0, 0, 0, 200);
    fork
      run_stim(100);
      begin
        repeat (9) @(posedge clk);
        do_reset(2);
      end
    join_any
    disable fork;
    s_csi_tvalid <= 0;
    stim.delete();
    repeat (30) @(posedge clk);
    if (expected.size() != 0) fail("bundles expected after reset");
    add_set(4, 3, 3, 1, 0, 0, 0, 300);
    run_stim(100);
    drain();

    $display("FIGURE csi_latency_%0d%s %0d target fixed", BANK_TONES, size_tag(), latency);
    $display("lane %0d/%0d/%0d: %0d beats, %0d bundles (%0d tones, %0d clamped), events %0d %0d %0d %0d %0d",
             BANK_TONES, MAX_STREAMS, MAX_RX, accepted, bundles_seen, real_seen, clamp_seen,
             event_count[0], event_count[1], event_count[2], event_count[3], event_count[4]);
    foreach (nshift_count[k]) if (nshift_count[k] == 0) fail($sformatf("noise shift %0d not seen", k));
    if (real_seen < 100 || clamp_seen == 0 || event_count[1] == 0 || event_count[2] == 0 ||
        event_count[3] == 0 || (BANK_TONES < 2048 && event_count[0] == 0) ||
        ((MAX_STREAMS < 4 || MAX_RX < 4) && event_count[4] < 5))
      fail("coverage too thin");
    done = 1;
  end

endmodule
