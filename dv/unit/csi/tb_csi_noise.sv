`include "hl_defs.vh"
`include "tb_lane_ports.svh"

module tb_csi_noise #(
    parameter int SWEEP = 1  // 0 skips the sweep
) (
    `TB_LANE_PORTS
);

  // Every tone exponent with every noise exponent, each with 128 mantissas: zero, both sides of
  // every power of two and random ones.
  localparam int EXPONENTS = 16;
  localparam int MANTISSAS = 128;

  typedef struct {
    int e;
    int nvar;
  } tone_t;

  logic         rst_n = 1'b0;
  logic         s_csi_tvalid = 1'b0;
  logic         s_csi_tready;
  logic [127:0] s_csi_tdata = '0;
  logic [ 35:0] s_csi_tuser = '0;
  logic         tone_valid;
  logic [  3:0] tone_exp;
  logic [ 16:0] tone_sigma;
  logic [  3:0] tone_nshift;
  logic [ 16:0] tone_sn;
  logic         tone_clamp;

  hl_csi dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_csi_tvalid  (s_csi_tvalid),
      .s_csi_tready  (s_csi_tready),
      .s_csi_tdata   (s_csi_tdata),
      .s_csi_tuser   (s_csi_tuser),
      .s_csi_tlast   (1'b0),
      .claim_ok_i    (1'b1),
      .claim_bank_i  (1'b0),
      .claim_o       (),
      .claim_nss_m1_o(),
      .claim_nrx_m1_o(),
      .claim_set_o   (),
      .discard_o     (),
      .tone_valid_o  (tone_valid),
      .tone_real_o   (),
      .tone_last_o   (),
      .tone_index_o  (),
      .tone_bank_o   (),
      .tone_h_o      (),
      .tone_exp_o    (tone_exp),
      .tone_sigma_o  (tone_sigma),
      .tone_nshift_o (tone_nshift),
      .tone_sn_o     (tone_sn),
      .tone_clamp_o  (tone_clamp),
      .tone_nss_m1_o (),
      .tone_nrx_m1_o (),
      .ev_range_o    (),
      .ev_tone_o     (),
      .ev_frame_o    (),
      .ev_nrx_o      (),
      .ev_clamp_o    (),
      .ev_geom_o     ()
  );

  `include "tb_root_floor.svh"

  localparam int unsigned RngSalt = 3;
  localparam int SEED = 5;
  `include "tb_rng.svh"

  // EXPECTED VALUES
  tone_t sent[$];
  int checked = 0;
  int clamped = 0;
  int shift_seen[13];

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR noise sweep: %s", what);
  endtask

  always @(negedge clk) begin
    if (tone_valid) begin
      tone_t t;
      longint n;
      int sigma;
      int nshift;
      int sn;
      bit clamp;
      t = sent.pop_front();
      n = longint'(t.nvar & 12'hFFF) << (20 + 2 * t.e - (t.nvar >> 12));
      noise_expected(n, sigma, clamp, nshift, sn);
      if (!clamp) shift_seen[nshift]++;
      if (clamp) clamped++;
      if (tone_exp != t.e[3:0] || tone_sigma != sigma[16:0] || tone_clamp != clamp ||
          tone_nshift != nshift[3:0] || tone_sn != sn[16:0])
        fail($sformatf(
             "e %0d noise %h: exp %0d sigma %0d clamp %0b nshift %0d sn %0d, expected sigma %0d clamp %0b nshift %0d sn %0d",
             t.e,
             t.nvar,
             tone_exp,
             tone_sigma,
             tone_clamp,
             tone_nshift,
             tone_sn,
             sigma,
             clamp,
             nshift,
             sn
             ));
      checked++;
    end
  end

  // DRIVER
  // One open set of one-entry tones, so each beat is a whole tone. The entry 0x4000 >> e gives
  // the exponent e, and an all-zero entry gives 15.
  initial begin
    errors = 0;
    done   = 0;
    if (SWEEP != 0) begin
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      repeat (2) @(posedge clk);
      @(negedge clk);
      for (int e = 0; e < EXPONENTS; e++) begin
        for (int k = 0; k < EXPONENTS * MANTISSAS; k++) begin
          tone_t t;
          int mant;
          int step;
          step = k % MANTISSAS;
          if (step < 12) mant = 1 << step;
          else if (step < 24) mant = (2 << (step - 12)) - 1;
          else if (step == 24) mant = 0;
          else mant = int'(rnd() & 12'hFFF);
          t.e = e;
          t.nvar = (k / MANTISSAS) << 12 | mant;
          s_csi_tdata = '0;
          s_csi_tdata[15:0] = e == 15 ? 16'h0 : 16'(16'h4000 >> e);
          s_csi_tuser = '0;
          s_csi_tuser[`HL_CSI_TONE_LSB+:11] = 11'(k);
          s_csi_tuser[`HL_CSI_NVAR_LSB+:16] = 16'(t.nvar);
          s_csi_tvalid = 1'b1;
          while (!s_csi_tready) @(negedge clk);
          sent.push_back(t);
          @(negedge clk);
          s_csi_tvalid = 1'b0;
        end
      end
      repeat (40) @(negedge clk);
      if (sent.size() != 0) fail($sformatf("%0d tones missing", sent.size()));
      foreach (shift_seen[k])
      if (shift_seen[k] == 0) fail($sformatf("noise shift %0d not seen", k));
      $display("noise sweep: %0d tones, %0d clamped", checked, clamped);
    end
    done = 1;
  end

endmodule
