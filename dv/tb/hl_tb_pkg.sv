`include "hl_defs.vh"

package hl_tb_pkg;

  import hl_model_pkg::*;
  import hl_check_pkg::*;

  // BANK TIMING
  // Cycles from a handshake to the first cycle in which the bank shows its new state
  localparam int BANK_READY_WRITTEN   = 382;  // s_csi tlast beat that writes a record
  localparam int BANK_READY_UNWRITTEN = 381;  // s_csi tlast beat that writes none
  localparam int BANK_FREE_DRAINED    = 1;    // m_llr beat of the last vector of a draining bank

  // CONSTELLATIONS
  function automatic int pam_size(int modulation);
    case (modulation)
      0, 1:    return 2;
      2:       return 4;
      3:       return 8;
      4:       return 16;
      5:       return 32;
      default: return 64;
    endcase
  endfunction

  function automatic int amp_q16(int modulation);
    case (modulation)
      0:       return 65536;
      1:       return 46341;
      2:       return 20724;
      3:       return 10112;
      4:       return 5026;
      5:       return 2510;
      default: return 1254;
    endcase
  endfunction

  // RANDOM HELPERS
  function automatic int urange(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic int quantize(real v);
    real s;
    s = v * 32768.0;
    if (s >= 32767.0) return 32767;
    if (s <= -32768.0) return -32768;
    return int'(s);
  endfunction

  function automatic real pow2(int e);
    real p;
    p = 1.0;
    repeat (e) p = p * 2.0;
    return p;
  endfunction

  // NOISE VARIANCE FLOAT
  function automatic bit [15:0] nvar_code(real v);
    int m;
    if (v <= 0.0) return 16'd0;
    for (int e = 15; e >= 0; e--) begin
      m = int'(v * 4096.0 * pow2(e));
      if (m <= 4095) return {e[3:0], m[11:0]};
    end
    return 16'h0FFF;
  endfunction

  function automatic real nvar_value(bit [15:0] code);
    return real'(code[11:0]) / 4096.0 / pow2(code[15:12]);
  endfunction

  // TRANSACTIONS
  class hl_csi_item;
    bit [`HL_AXIS_DATA_W-1:0] data;
    bit [`HL_CSI_TUSER_W-1:0] user;
    bit                       last;
    int                       gap;
    bit                       accepted;
    longint                   xfer_cycle;
  endclass

  class hl_rx_item;
    bit [`HL_AXIS_DATA_W-1:0] data;
    bit [`HL_RX_TUSER_W-1:0]  user;
    bit                       last;
    int                       gap;
    bit                       accepted;
    longint                   xfer_cycle;
    longint                   present_cycle = -1;
    int                       hold_set = -1;  // not presented before a bank shows this set ready
    int                       level_i[4];  // transmitted level index m per original stream
    int                       level_q[4];
  endclass

  class hl_apb_item;
    bit                       write;
    bit [`HL_APB_ADDR_W-1:0]  addr;
    bit [31:0]                wdata;
    bit [3:0]                 strb = 4'hF;
    bit [2:0]                 prot = 3'($urandom);
    bit                       compare_all;  // also volatile registers, only when idle
    bit [31:0]                rdata;
    bit                       slverr;
    bit [31:0]                model_rdata;
    bit                       model_slverr;
    bit                       done;
    longint                   done_cycle;
  endclass

  class hl_latency_rec;
    longint adm_cycle;
    bit     tree;
  endclass

  // CHANNEL SETS
  class hl_tone_channel;
    int hr[4][4];  // h(r, c), codes
    int hi[4][4];
  endclass

  class hl_channel_set;
    int             id;
    int             nss;
    int             nrx;
    int             tones[$];
    hl_tone_channel h[int];
    bit [15:0]      code[int];

    function new(int id, int nss, int nrx);
      this.id  = id;
      this.nss = nss;
      this.nrx = nrx;
    endfunction

    function bit has_tone(int tone);
      return h.exists(tone);
    endfunction
  endclass

  // CHANNEL AND SYMBOL GENERATOR
  class hl_gen;

    // kind: 0 Gaussian, 1 rank deficient, 2 zero column, 3 all zero, 4 full scale
    static function hl_tone_channel channel(int nss, int kind, real power);
      hl_tone_channel t;
      real            sd;
      int             a;
      int             b;
      t  = new;
      sd = $sqrt(power / 2.0);
      for (int r = 0; r < 4; r++)
        for (int c = 0; c < 4; c++) begin
          t.hr[r][c] = quantize(sd * gauss());
          t.hi[r][c] = quantize(sd * gauss());
        end
      case (kind)
        1: begin
          if (nss > 1) begin
            a = urange(0, nss - 1);
            b = (a + urange(1, nss - 1)) % nss;
            for (int r = 0; r < 4; r++) begin
              t.hr[r][b] = t.hr[r][a];
              t.hi[r][b] = t.hi[r][a];
            end
          end else
            for (int r = 0; r < 4; r++) begin
              t.hr[r][0] = t.hr[r][0] >>> 11;
              t.hi[r][0] = t.hi[r][0] >>> 11;
            end
        end
        2: begin
          b = urange(0, nss - 1);
          for (int r = 0; r < 4; r++) begin
            t.hr[r][b] = 0;
            t.hi[r][b] = 0;
          end
        end
        3:
          for (int r = 0; r < 4; r++)
            for (int c = 0; c < 4; c++) begin
              t.hr[r][c] = 0;
              t.hi[r][c] = 0;
            end
        4:
          for (int r = 0; r < 4; r++)
            for (int c = 0; c < 4; c++) begin
              t.hr[r][c] = chance(50) ? 32767 : (chance(50) ? -32768 : -32767);
              t.hi[r][c] = chance(50) ? 32767 : (chance(50) ? -32768 : -32767);
            end
        default: ;
      endcase
      return t;
    endfunction

    static function hl_channel_set make_set(int id, int nss, int nrx, int tones[$], int kind_pct = 0,
                                            real snr_db = -1.0);
      hl_channel_set s;
      real           power;
      real           snr;
      int            kind;
      s     = new(id, nss, nrx);
      power = 0.12 / real'(nss);
      foreach (tones[i]) begin
        kind = chance(kind_pct) ? urange(1, 4) : 0;
        s.tones.push_back(tones[i]);
        s.h[tones[i]] = channel(nss, kind, power);
        snr = (snr_db < 0.0) ? real'(urange(3, 40)) : snr_db;
        s.code[tones[i]] = nvar_code(0.12 * $pow(10.0, -snr / 10.0));
      end
      return s;
    endfunction

    static function bit [`HL_CSI_TUSER_W-1:0] csi_user(int tone, bit [15:0] code, int nss, int nrx, int id,
                                                      bit discard);
      bit [`HL_CSI_TUSER_W-1:0] u;
      u = '0;
      u[`HL_CSI_TONE_LSB+:`HL_TONE_W]     = tone[`HL_TONE_W-1:0];
      u[`HL_CSI_NVAR_LSB+:`HL_CSI_NVAR_W] = code;
      u[`HL_CSI_NSS_LSB+:2]               = 2'(nss - 1);
      u[`HL_CSI_NRX_LSB+:2]               = 2'(nrx - 1);
      u[`HL_CSI_SET_LSB+:`HL_SET_ID_W]    = 4'(id);
      u[`HL_CSI_DISCARD_BIT]              = discard;
      return u;
    endfunction

    static function hl_csi_item csi_beat(hl_channel_set s, int tone, int col, bit discard, bit last);
      hl_csi_item     it;
      hl_tone_channel t;
      it = new;
      t  = s.h[tone];
      for (int r = 0; r < 4; r++) begin
        it.data[32*r+:16]    = 16'(t.hr[r][col]);
        it.data[32*r+16+:16] = 16'(t.hi[r][col]);
      end
      it.user = csi_user(tone, s.code[tone], s.nss, s.nrx, s.id, discard);
      it.last = last;
      return it;
    endfunction

    static function void set_beats(hl_channel_set s, ref hl_csi_item q[$], input bit discard = 0,
                                   input int gap_pct = 0, input int gap_max = 4);
      hl_csi_item it;
      foreach (s.tones[i])
        for (int c = 0; c < s.nss; c++) begin
          it     = csi_beat(s, s.tones[i], c, discard && i == 0 && c == 0,
                            i == s.tones.size() - 1 && c == s.nss - 1);
          it.gap = chance(gap_pct) ? urange(1, gap_max) : 0;
          q.push_back(it);
        end
    endfunction

    // Beats of a decoy set with the geometry and id of s go in front of the beats of s, whose later
    // records overwrite the decoy records. The discard flag moves to the new first beat.
    static function void prepend_decoy(hl_channel_set s, int tones[$], ref hl_csi_item beats[$],
                                       input int kind_pct = 20);
      hl_channel_set decoy;
      hl_csi_item    decoy_beats[$];
      decoy = make_set(s.id, s.nss, s.nrx, tones, kind_pct);
      set_beats(decoy, decoy_beats, 0, 0, 4);
      decoy_beats[$].last                      = 0;
      decoy_beats[0].user[`HL_CSI_DISCARD_BIT] = beats[0].user[`HL_CSI_DISCARD_BIT];
      beats[0].user[`HL_CSI_DISCARD_BIT]       = 0;
      for (int i = decoy_beats.size() - 1; i >= 0; i--) beats.push_front(decoy_beats[i]);
    endfunction

    static function bit [`HL_RX_TUSER_W-1:0] rx_user(int tone, bit sop, bit swap, int id);
      bit [`HL_RX_TUSER_W-1:0] u;
      u = '0;
      u[`HL_RX_TONE_LSB+:`HL_TONE_W]  = tone[`HL_TONE_W-1:0];
      u[`HL_RX_SOP_BIT]               = sop;
      u[`HL_RX_SWAP_BIT]              = swap;
      u[`HL_RX_SET_LSB+:`HL_SET_ID_W] = 4'(id);
      return u;
    endfunction

    // sat_pct: chance that a lane is driven to full scale
    static function hl_rx_item rx_vector(hl_channel_set s, int tone, int modulation[4], int sat_pct = 0);
      hl_rx_item      it;
      hl_tone_channel t;
      int             nss;
      int             nrx;
      real            xr[4];
      real            xi[4];
      real            yr;
      real            yi;
      real            a;
      real            nsd;
      int             p;
      it  = new;
      nss = (s == null) ? 4 : s.nss;
      nrx = (s == null) ? 4 : s.nrx;
      if (s != null && s.has_tone(tone)) begin
        t   = s.h[tone];
        nsd = $sqrt(nvar_value(s.code[tone]) / 2.0);
      end else begin
        t   = channel(nss, 0, 0.12 / real'(nss));
        nsd = 0.01;
      end
      for (int c = 0; c < 4; c++) begin
        p     = pam_size(modulation[c]);
        a     = real'(amp_q16(modulation[c])) / 65536.0;
        it.level_i[c] = (c < nss) ? urange(0, p - 1) : 0;
        it.level_q[c] = (c < nss && modulation[c] != 0) ? urange(0, p - 1) : 0;
        xr[c] = (c < nss) ? real'(2 * it.level_i[c] - p + 1) * a : 0.0;
        xi[c] = (c < nss && modulation[c] != 0) ? real'(2 * it.level_q[c] - p + 1) * a : 0.0;
      end
      for (int r = 0; r < 4; r++) begin
        yr = nsd * gauss();
        yi = nsd * gauss();
        for (int c = 0; c < nss; c++) begin
          yr += (real'(t.hr[r][c]) * xr[c] - real'(t.hi[r][c]) * xi[c]) / 32768.0;
          yi += (real'(t.hr[r][c]) * xi[c] + real'(t.hi[r][c]) * xr[c]) / 32768.0;
        end
        it.data[32*r+:16]    = 16'(quantize(yr));
        it.data[32*r+16+:16] = 16'(quantize(yi));
        if (r >= nrx) it.data[32*r+:32] = $urandom;
        if (chance(sat_pct)) it.data[32*r+:16] = chance(50) ? 16'h7FFF : 16'h8000;
        if (chance(sat_pct)) it.data[32*r+16+:16] = chance(50) ? 16'h7FFF : 16'h8001;
      end
      return it;
    endfunction

    static function void symbol(hl_channel_set s, int id, int tones[$], int modulation[4], bit sop, bit swap,
                                ref hl_rx_item q[$], input int gap_pct = 0, input int gap_max = 4,
                                input int sat_pct = 0);
      hl_rx_item it;
      foreach (tones[i]) begin
        it      = rx_vector(s, tones[i], modulation, sat_pct);
        it.user = rx_user(tones[i], sop && i == 0, swap && i == 0, id);
        it.last = (i == tones.size() - 1);
        it.gap  = chance(gap_pct) ? urange(1, gap_max) : 0;
        q.push_back(it);
      end
    endfunction

  endclass

  // ENVIRONMENT
  class hl_env;

    virtual hl_csi_if csi_vif;
    virtual hl_rx_if  rx_vif;
    virtual hl_llr_if llr_vif;
    virtual hl_apb_if apb_vif;
    virtual hl_sys_if sys_vif;

    hl_model          model;
    int               bank_tones;
    int               max_streams;
    int               max_rx;
    int               k_max;
    longint           cycle;
    bit               running;

    // drivers
    hl_csi_item       csi_q[$];
    hl_csi_item       csi_cur;
    int               csi_wait;
    hl_rx_item        rx_q[$];
    hl_rx_item        rx_cur;
    int               rx_wait;
    hl_apb_item       apb_q[$];
    hl_apb_item       apb_cur;
    int               apb_phase;
    int               reset_left;

    // m_llr sink
    int               stall_pct;
    int               burst_per_mille;
    int               burst_min = 20;
    int               burst_max = 200;
    int               burst_left;
    bit               force_stall;
    bit               ready_plan[$];  // m_llr_tready of the coming cycles, ahead of the random sink
    bit               ready_at[longint];  // m_llr_tready of given cycles, ahead of the plan
    bit               keep_ready;
    bit               ready_log[longint];  // m_llr_tready by cycle, kept while keep_ready is set

    // admission prediction
    bit               prev_rst_n;
    bit               prev_acc;
    int               outstanding;
    longint           last_tree;
    bit               first_of_symbol;
    int               wait_cnt;
    longint           admit_checks;

    // latency and throughput
    hl_latency_rec    lat_q[$];
    longint           last_llr_stall;
    longint           clean_count;
    int               clean_min;
    int               clean_max;
    longint           clean_tree_count;
    int               clean_tree_min;
    int               clean_tree_max;
    int               lat_max;
    longint           meas_first;
    longint           meas_last;
    longint           meas_count;
    bit               meas_on;
    longint           adm_cycles[$];  // admission cycles, kept while keep_adm is set
    bit               adm_tree[$];
    bit               keep_adm;
    longint           tree_count;

    // counts
    longint           csi_count;
    longint           rx_count;
    longint           llr_count;
    longint           llr_err_count;
    longint           last_progress;
    longint           watchdog = 50000;
    bit               trace;
    longint           llr_cycles[$];
    bit               keep_llr;
    bit [`HL_LLR_DATA_W-1:0]  llr_data_log[$];  // m_llr beats, kept while keep_llr is set
    bit [`HL_LLR_TUSER_W-1:0] llr_user_log[$];
    bit [`HL_LLR_DATA_W-1:0]  model_data_log[$];
    longint           reset_rise;  // first cycle with rst_n high after a reset
    longint           csi_cycles[$];
    bit               keep_bank;
    longint           bank_log_cycle[$];  // BANK changes, kept while keep_bank is set
    bit [15:0]        bank_log_value[$];
    bit               irq_log[256];

    // bank transition check
    bit               bank_known;       // bank_next holds the states allowed in this cycle
    bit [7:0]         bank_next[2];     // allowed states, one bit per state code
    int               bank_next_id[2];  // set id every allowed state must show
    string            bank_why[2];      // event behind the allowed states
    bit [15:0]        bank_prev;        // BANK in the cycle before
    int               bank_open = -1;   // bank of the set being framed on s_csi
    longint           bank_due[2] = '{-1, -1};  // first cycle ready or free, -1 while not known
    string            bank_due_why[2];  // event behind bank_due
    bit               bank_due_written[2];  // the tlast behind bank_due wrote a record
    bit               bank_changed;     // BANK differs from the cycle before
    int               bank_pending[2];  // vectors admitted against the bank and not yet sent
    int               vec_bank[$];      // bank of every vector in flight, -1 for none
    longint           bank_changes[8];  // changes seen, by the state entered
    longint           bank_cycles;
    longint           bank_timed[3];    // changes at a figure: ready with a record, ready without, free

    // BANK reads
    bit               bank_reads = 1;   // place BANK reads at bank changes while APB is idle
    int               bank_read_phase;  // 0 idle, 1 setup, 2 access of a placed read
    longint           bank_read_cycle = -10;  // access phase of the last BANK read
    longint           bank_reads_checked;
    longint           bank_reads_placed;
    longint           bank_reads_at;      // reads in the first cycle of a new state
    longint           bank_reads_before;  // reads in the last cycle of an old state

    // s_csi first beats
    bit               csi_held;              // a first beat was held in the cycle before, no bank free
    longint           csi_tone_start = -10;  // last accepted beat that started a tone
    longint           csi_tone_end = -10;    // last accepted beat that completed a tone or carried tlast
    longint           csi_free_checks;

    // irq check
    int               irq_quiet = 32;         // idle cycles after which STATUS of the model is exact
    bit               irq_prev;               // irq in the cycle before
    bit               irq_predicted[4];       // model |(STATUS & IRQ_ENABLE) at the end of a cycle, by cycle % 4
    bit               irq_enable_zero[4];     // IRQ_ENABLE zero during a cycle, by cycle % 4
    longint           irq_write_cycle = -10;  // last write to STATUS or IRQ_ENABLE
    longint           irq_read_cycle = -10;   // last STATUS read
    bit               irq_read_expected;      // irq that read implies one cycle later
    longint           last_rst_low;
    longint           last_busy;        // last cycle with a transfer presented, a vector in flight or a bank writing
    longint           irq_checks;       // cycles in which irq was compared with the model
    longint           irq_highs;        // of those, cycles with irq high
    longint           irq_idle_checks;  // of those, cycles compared with the model's STATUS
    longint           irq_idle_highs;
    longint           irq_falls;

    function new(virtual hl_csi_if csi_vif, virtual hl_rx_if rx_vif, virtual hl_llr_if llr_vif,
                 virtual hl_apb_if apb_vif, virtual hl_sys_if sys_vif, int bank_tones, int max_streams = 4,
                 int max_rx = 4, int k_max = 16);
      this.csi_vif    = csi_vif;
      this.rx_vif     = rx_vif;
      this.llr_vif    = llr_vif;
      this.apb_vif    = apb_vif;
      this.sys_vif    = sys_vif;
      this.bank_tones  = bank_tones;
      this.max_streams = max_streams;
      this.max_rx      = max_rx;
      this.k_max       = k_max;
      model            = new(bank_tones, k_max, max_streams, max_rx);
      last_tree       = -1000;
      clean_min       = 1 << 30;
      clean_tree_min  = 1 << 30;
      csi_wait        = -1;
      rx_wait         = -1;
      first_of_symbol = 1;
      reset_left      = 4;
      running         = 1;
      void'($value$plusargs("WATCHDOG=%d", watchdog));
      trace = $test$plusargs("TRACE");
      drive();
    endfunction

    // BANK REGISTER VIEW
    function bit [15:0] bank_reg();
      bit [15:0] b;
      b        = '0;
      b[2:0]   = sys_vif.bank_state[2:0];
      b[7:4]   = sys_vif.bank_set[3:0];
      b[10:8]  = sys_vif.bank_state[5:3];
      b[15:12] = sys_vif.bank_set[7:4];
      return b;
    endfunction

    static function int bank_state_of(bit [15:0] b, int bank);
      return bank ? int'(b[10:8]) : int'(b[2:0]);
    endfunction

    static function int bank_set_of(bit [15:0] b, int bank);
      return bank ? int'(b[15:12]) : int'(b[7:4]);
    endfunction

    // bank holding set id with a given state, -1 when none
    function int bank_with(int id, int state);
      bit [15:0] b;
      b = bank_reg();
      for (int k = 0; k < 2; k++)
        if (bank_state_of(b, k) == state && bank_set_of(b, k) == id) return k;
      return -1;
    endfunction

    // MODEL REGISTER VIEW
    function bit [31:0] model_reg(bit [11:0] addr);
      bit [31:0] d;
      bit        e;
      model.apb_read(addr, d, e);
      return d;
    endfunction

    // ADMISSION PREDICTION
    function bit predict_ready(bit [15:0] breg, output bit wait_applies, output string why);
      bit [`HL_RX_TUSER_W-1:0] u;
      int                      id;
      bit                      first;
      bit                      reading_x;
      bit                      ready_x;
      bit                      newer;
      bit                      tree;
      bit [31:0]               swap_wait;
      int                      st;
      int                      sid;
      u            = rx_vif.tuser;
      id           = int'(u[`HL_RX_SET_LSB+:`HL_SET_ID_W]);
      first        = first_of_symbol || u[`HL_RX_SOP_BIT];
      reading_x    = 0;
      ready_x      = 0;
      newer        = 0;
      wait_applies = 0;
      for (int k = 0; k < 2; k++) begin
        st  = bank_state_of(breg, k);
        sid = bank_set_of(breg, k);
        if (st == `HL_BANK_READING && sid == id) reading_x = 1;
        if (st == `HL_BANK_READY && sid == id) ready_x = 1;
        if (st == `HL_BANK_READY && ((sid - id) & 15) >= 1 && ((sid - id) & 15) <= 7) newer = 1;
      end
      tree         = model.rx_is_tree(u);
      swap_wait    = model_reg(`HL_REG_SWAP_WAIT) & 32'hFFFF;
      wait_applies = first && u[`HL_RX_SWAP_BIT] && !reading_x && !ready_x;
      why          = "";
      if (!(sys_vif.rst_n && prev_rst_n)) why = "reset";
      else if (prev_acc) why = "previous cycle accepted";
      else if (outstanding >= (tree ? `HL_LIMIT_TREE : `HL_LIMIT_LIN))
        why = $sformatf("outstanding %0d", outstanding);
      else if (!tree && cycle - last_tree < `HL_GAP_TREE_LIN) why = "tree gap";
      else if (wait_applies && !newer && !(swap_wait != 0 && wait_cnt >= int'(swap_wait)))
        why = $sformatf("rule 3 wait %0d of %0d", wait_cnt, swap_wait);
      return why == "";
    endfunction

    // BANK RULE OF THE PRESENTED S_RX BEAT
    // Returns the rule, 1 to 4, on the bank states at the start of the cycle, and the bank of rules
    // 1 and 2.
    function int rx_rule(bit [15:0] breg, output int bank);
      bit [`HL_RX_TUSER_W-1:0] u;
      int                      id;
      bit                      first;
      u     = rx_vif.tuser;
      id    = int'(u[`HL_RX_SET_LSB+:`HL_SET_ID_W]);
      first = first_of_symbol || u[`HL_RX_SOP_BIT];
      bank  = -1;
      for (int k = 0; k < 2; k++)
        if (bank_state_of(breg, k) == `HL_BANK_READING && bank_set_of(breg, k) == id) bank = k;
      if (bank >= 0) return 1;
      if (!first) return 4;
      for (int k = 1; k >= 0; k--)
        if (bank_state_of(breg, k) == `HL_BANK_READY && bank_set_of(breg, k) == id) bank = k;
      if (bank >= 0) return 2;
      return u[`HL_RX_SWAP_BIT] ? 3 : 4;
    endfunction

    static function string state_name(int st);
      case (st)
        `HL_BANK_FREE:     return "free";
        `HL_BANK_WRITING:  return "writing";
        `HL_BANK_READY:    return "ready";
        `HL_BANK_READING:  return "reading";
        `HL_BANK_DRAINING: return "draining";
        default:           return $sformatf("code %0d", st);
      endcase
    endfunction

    static function string state_list(bit [7:0] states);
      string s;
      s = "";
      for (int k = 0; k < 8; k++)
        if (states[k]) s = (s == "") ? state_name(k) : {s, " or ", state_name(k)};
      return s;
    endfunction

    // FRAMING OF THE PRESENTED S_CSI BEAT
    // From the framing state of the model before the beat: first of its set, starts a tone,
    // completes a tone and, with tlast, writes a record.
    function void csi_framing(output bit first, output bit starts, output bit completes, output bit writes);
      bit [`HL_CSI_TUSER_W-1:0] u;
      int                       tone;
      int                       nss;
      int                       cols;
      bit                       geom;
      u     = csi_vif.tuser;
      tone  = int'(u[`HL_CSI_TONE_LSB+:`HL_TONE_W]);
      first = !model.in_set;
      if (first) begin
        nss  = int'(u[`HL_CSI_NSS_LSB+:2]) + 1;
        geom = nss > max_streams || int'(u[`HL_CSI_NRX_LSB+:2]) + 1 > max_rx;
        cols = 0;
      end else begin
        nss  = model.set_nss;
        geom = model.set_geom;
        cols = (model.tone_cols > 0 && tone != model.tone_index) ? 0 : model.tone_cols;
      end
      starts    = cols == 0;
      completes = cols + 1 == nss;
      writes    = completes && tone < bank_tones && !geom;
    endfunction

    // BANK TRANSITIONS
    // The bank states and set ids of each cycle must be the ones that the states and events of the
    // cycle before give. A claim, a swap, a discard and a reset act in the next cycle. A writing
    // bank turns ready a fixed number of cycles after the tlast of its set, and a draining bank free
    // a fixed number after its last vector left (BANK TIMING). A reading bank whose vectors have all
    // left is free from the cycle after a swap. Called before the model takes the transfers.
    function void bank_step(bit rst_n, bit [15:0] breg, bit csi_x, bit rx_x, bit llr_x);
      bit [`HL_CSI_TUSER_W-1:0] cu;
      bit                       csi_first;
      bit                       first_beat;
      bit                       starts;
      bit                       completes;
      bit                       writes;
      bit                       discard;
      int                       claim;
      int                       swap;
      int                       rule;
      int                       bank;
      int                       id;
      int                       age;
      int                       st;
      int                       old;
      int                       sid;
      bit                       rule3_free[2];
      bit                       due_now;

      // states against those allowed
      for (int b = 0; b < 2; b++) begin
        st  = bank_state_of(breg, b);
        sid = bank_set_of(breg, b);
        old = bank_state_of(bank_prev, b);
        if (bank_known) begin
          if (!bank_next[b][st] || sid != bank_next_id[b])
            fail($sformatf("BANK cycle %0d: bank %0d %s with set %0d, allowed %s with set %0d (%s)", cycle, b,
                           state_name(st), sid, state_list(bank_next[b]), bank_next_id[b], bank_why[b]));
          if (st != old) begin
            bank_changes[st]++;
            if (old == `HL_BANK_WRITING && st == `HL_BANK_READY) bank_timed[bank_due_written[b] ? 0 : 1]++;
            if (old inside {`HL_BANK_READING, `HL_BANK_DRAINING} && st == `HL_BANK_FREE) bank_timed[2]++;
          end
        end
      end
      bank_changed = bank_known && breg != bank_prev;
      if (bank_known) bank_cycles++;
      if (bank_changed && bank_read_cycle == cycle - 1) bank_reads_before++;

      // events of this cycle
      cu = csi_vif.tuser;
      csi_framing(first_beat, starts, completes, writes);
      csi_first  = csi_vif.tvalid && first_beat;
      discard    = csi_first && cu[`HL_CSI_DISCARD_BIT];
      claim      = -1;
      swap       = -1;
      rule       = 4;
      bank       = -1;
      rule3_free = '{0, 0};
      if (csi_x && csi_first)
        for (int b = 1; b >= 0; b--) if (bank_state_of(breg, b) == `HL_BANK_FREE) claim = b;
      if (rx_vif.tvalid) begin
        rule = rx_rule(breg, bank);
        id   = int'(rx_vif.tuser[`HL_RX_SET_LSB+:`HL_SET_ID_W]);
        if (rule == 2 && rx_x) swap = bank;
        if (rule == 3)
          for (int b = 0; b < 2; b++) begin
            age = (id - bank_set_of(breg, b)) & 15;
            if (bank_state_of(breg, b) == `HL_BANK_READY && age >= 1 && age <= 8) rule3_free[b] = 1;
          end
      end

      // vectors in flight by bank, set ends by bank
      if (!rst_n) begin
        vec_bank.delete();
        bank_pending = '{0, 0};
        bank_due     = '{-1, -1};
        bank_open    = -1;
      end else begin
        if (llr_x && vec_bank.size() > 0) begin
          if (vec_bank[0] >= 0) bank_pending[vec_bank[0]]--;
          void'(vec_bank.pop_front());
        end
        if (rx_x) begin
          vec_bank.push_back(rule <= 2 ? bank : -1);
          if (rule <= 2) bank_pending[bank]++;
        end
        if (claim >= 0) begin
          bank_open       = claim;
          bank_due[claim] = -1;
        end
        if (csi_x && csi_vif.tlast) begin
          if (bank_open >= 0) begin
            bank_due[bank_open]         = cycle + (writes ? BANK_READY_WRITTEN : BANK_READY_UNWRITTEN);
            bank_due_written[bank_open] = writes;
            if (writes) bank_due_why[bank_open] = $sformatf("tlast with a record in cycle %0d", cycle);
            else bank_due_why[bank_open] = $sformatf("tlast without a record in cycle %0d", cycle);
          end
          bank_open = -1;
        end
      end

      // states allowed in the next cycle
      for (int b = 0; b < 2; b++) begin
        st              = bank_state_of(breg, b);
        bank_next_id[b] = bank_set_of(breg, b);
        if (!rst_n) begin
          bank_next[b]    = 8'd1 << `HL_BANK_FREE;
          bank_next_id[b] = 0;
          bank_why[b]     = "reset";
        end else
          case (st)
            `HL_BANK_FREE:
            if (claim == b) begin
              bank_next[b]    = 8'd1 << `HL_BANK_WRITING;
              bank_next_id[b] = int'(cu[`HL_CSI_SET_LSB+:`HL_SET_ID_W]);
              bank_why[b]     = $sformatf("claim in cycle %0d", cycle);
            end else begin
              bank_next[b] = 8'd1 << `HL_BANK_FREE;
              bank_why[b]  = $sformatf("free without a claim in cycle %0d", cycle);
            end
            `HL_BANK_WRITING: begin
              due_now      = bank_due[b] >= 0 && cycle + 1 >= bank_due[b];
              bank_next[b] = 8'd1 << (due_now ? `HL_BANK_READY : `HL_BANK_WRITING);
              bank_why[b]  = bank_due[b] >= 0 ? $sformatf("%s, ready from cycle %0d", bank_due_why[b], bank_due[b]) :
                                                $sformatf("writing, tlast of its set not accepted by cycle %0d", cycle);
            end
            `HL_BANK_READY:
            if (swap == b) begin
              bank_next[b] = 8'd1 << `HL_BANK_READING;
              bank_due[b]  = -1;
              bank_why[b]  = $sformatf("rule-2 swap admitted in cycle %0d", cycle);
            end else if (discard || rule3_free[b]) begin
              bank_next[b] = 8'd1 << `HL_BANK_FREE;
              bank_why[b]  = $sformatf("%s in cycle %0d", discard ? "s_csi discard" : "rule-3 discard", cycle);
            end else begin
              bank_next[b] = 8'd1 << `HL_BANK_READY;
              bank_why[b]  = $sformatf("ready, no swap or discard in cycle %0d", cycle);
            end
            `HL_BANK_READING:
            if (swap >= 0 && swap != b) begin
              if (bank_pending[b] == 0) begin
                bank_due[b]     = cycle + BANK_FREE_DRAINED;
                bank_due_why[b] = $sformatf("swap in cycle %0d with every vector sent", cycle);
              end
              due_now      = bank_due[b] >= 0 && cycle + 1 >= bank_due[b];
              bank_next[b] = 8'd1 << (due_now ? `HL_BANK_FREE : `HL_BANK_DRAINING);
              bank_why[b]  = $sformatf("swap to the other bank in cycle %0d, %0d of its vectors unsent", cycle,
                                       bank_pending[b]);
            end else begin
              bank_next[b] = 8'd1 << `HL_BANK_READING;
              bank_why[b]  = $sformatf("reading, no swap to the other bank in cycle %0d", cycle);
            end
            `HL_BANK_DRAINING: begin
              if (bank_due[b] < 0 && bank_pending[b] == 0) begin
                bank_due[b]     = cycle + BANK_FREE_DRAINED;
                bank_due_why[b] = $sformatf("last vector sent in cycle %0d", cycle);
              end
              due_now      = bank_due[b] >= 0 && cycle + 1 >= bank_due[b];
              bank_next[b] = 8'd1 << (due_now ? `HL_BANK_FREE : `HL_BANK_DRAINING);
              bank_why[b]  = bank_due[b] >= 0 ? $sformatf("draining, %s, free from cycle %0d", bank_due_why[b],
                                                          bank_due[b]) :
                             $sformatf("draining, %0d of its vectors unsent after cycle %0d", bank_pending[b], cycle);
            end
            // an illegal code has been reported, so anything may follow it
            default: begin
              bank_next[b] = 8'hFF;
              bank_why[b]  = "illegal state code before";
            end
          endcase
      end
      bank_known = 1;
      bank_prev  = breg;
    endfunction

    // S_CSI FIRST BEATS
    // A first beat of a set is held while no bank is free at the start of the cycle. One held in the
    // cycle before is accepted in the cycle a bank turns free, unless the tone spacing holds it.
    function void csi_step(bit rst_ok, bit [15:0] breg, bit csi_x);
      bit first;
      bit starts;
      bit completes;
      bit writes;
      bit free;
      bit spaced;
      if (!rst_ok) begin
        csi_held = 0;
        return;
      end
      csi_framing(first, starts, completes, writes);
      free = bank_state_of(breg, 0) == `HL_BANK_FREE || bank_state_of(breg, 1) == `HL_BANK_FREE;
      if (csi_vif.tvalid && first) begin
        spaced = cycle >= csi_tone_start + 4 && (!(completes || csi_vif.tlast) || cycle >= csi_tone_end + 4);
        if (!free && csi_vif.tready)
          fail($sformatf("CSI cycle %0d: first beat of a set accepted with no bank free, BANK %04x", cycle, breg));
        if (free && csi_held && spaced) begin
          csi_free_checks++;
          if (!csi_vif.tready)
            fail($sformatf("CSI cycle %0d: first beat of a set held although a bank turned free, BANK %04x", cycle,
                           breg));
        end
      end
      csi_held = csi_vif.tvalid && first && !free;
      if (csi_x && starts) csi_tone_start = cycle;
      if (csi_x && (completes || csi_vif.tlast)) csi_tone_end = cycle;
    endfunction

    // BANK READS
    // A BANK read returns the bank states of its access phase, reserved bits zero.
    function void bank_read(bit [15:0] breg);
      bank_reads_checked++;
      if (apb_vif.pslverr !== 1'b0 || apb_vif.prdata !== {16'd0, breg})
        fail($sformatf("BANK cycle %0d: read %08x with PSLVERR %b, banks %04x in this cycle", cycle, apb_vif.prdata,
                       apb_vif.pslverr, breg));
      if (bank_changed) bank_reads_at++;
      bank_read_cycle = cycle;
    endfunction

    // Reads go to the cycle in which a writing bank turns ready or the one before, by the parity of
    // that cycle, and to every other cycle while a draining bank has one vector left to send.
    function bit bank_read_wanted();
      bit [15:0] breg;
      if (!bank_reads || !(sys_vif.rst_n && prev_rst_n)) return 0;
      breg = bank_reg();
      for (int b = 0; b < 2; b++) begin
        if (bank_state_of(breg, b) == `HL_BANK_WRITING && bank_due[b] >= 0 &&
            cycle + 1 == bank_due[b] - bank_due[b] % 2)
          return 1;
        if (bank_state_of(breg, b) == `HL_BANK_DRAINING && bank_pending[b] <= 1) return 1;
      end
      return 0;
    endfunction

    // PER-CYCLE STEP, CALLED AT THE FALLING EDGE
    // Signals seen here are the ones the next rising edge samples; drive() runs just after that edge.
    function void tick();
      bit            rst_n;
      bit            rst_ok;
      bit [15:0]     breg;
      bit            csi_x;
      bit            rx_x;
      bit            llr_x;
      hl_apb_item    apb_x;
      bit            pred;
      bit            wait_applies;
      string         why;
      hl_latency_rec rec;
      bit            due;
      bit            tree;
      bit [`HL_STATUS_W-1:0] en_start;

      rst_n  = sys_vif.rst_n;
      rst_ok = rst_n && prev_rst_n;
      breg   = bank_reg();
      model.begin_cycle();
      en_start = model.irq_enable;
      csi_x  = csi_vif.tvalid && csi_vif.tready;
      rx_x   = rx_vif.tvalid && rx_vif.tready;
      llr_x  = llr_vif.tvalid && llr_vif.tready;
      apb_x  = null;
      if (apb_cur != null && apb_phase == 2 && apb_vif.pready) apb_x = apb_cur;

      if (!rst_ok && (csi_x || rx_x || llr_vif.tvalid || apb_vif.pready))
        fail($sformatf("RESET transfer or valid in reset or the cycle after (csi %0d rx %0d llr_valid %0d pready %0d)",
                       csi_x, rx_x, llr_vif.tvalid, apb_vif.pready));

      if (keep_bank && (bank_log_value.size() == 0 || bank_log_value[$] != breg)) begin
        bank_log_cycle.push_back(cycle);
        bank_log_value.push_back(breg);
      end

      bank_step(rst_n, breg, csi_x, rx_x, llr_x);
      csi_step(rst_ok, breg, csi_x);
      if (apb_x != null && !apb_x.write && apb_x.addr == `HL_REG_BANK) bank_read(breg);
      if (bank_read_phase == 2 && apb_vif.pready) begin
        bank_read(breg);
        bank_reads_placed++;
        bank_read_phase = 0;
      end

      // admission
      wait_applies = 0;
      if (rx_vif.tvalid && rx_cur != null && rx_cur.present_cycle < 0) rx_cur.present_cycle = cycle;
      if (rx_vif.tvalid) begin
        pred = predict_ready(breg, wait_applies, why);
        admit_checks++;
        if (pred != rx_vif.tready)
          fail($sformatf("ADMIT cycle %0d s_rx_tready %0d predicted %0d (%s) tuser %05x bank %04x out %0d",
                         cycle, rx_vif.tready, pred, pred ? "no hold" : why, rx_vif.tuser, breg, outstanding));
      end

      // presentation time
      if (rst_ok) begin
        due = lat_q.size() > 0 &&
              cycle >= lat_q[0].adm_cycle + (lat_q[0].tree ? `HL_LAT_TREE : `HL_LAT_LIN);
        if (llr_vif.tvalid !== due)
          fail($sformatf("LATENCY cycle %0d m_llr_tvalid %0d, expected %0d (head admitted at %0d, %0d in flight)",
                         cycle, llr_vif.tvalid, due, lat_q.size() ? lat_q[0].adm_cycle : -1, lat_q.size()));
      end

      if (trace) begin
        if (rx_x) $display("TRACE %0d rx tuser %05x last %0d bank %04x", cycle, rx_vif.tuser, rx_vif.tlast, breg);
        if (csi_x && csi_vif.tuser[10:0] == 0 || csi_x && csi_vif.tlast)
          $display("TRACE %0d csi tuser %09x last %0d bank %04x", cycle, csi_vif.tuser, csi_vif.tlast, breg);
        if (apb_x != null)
          $display("TRACE %0d apb %s %03x wdata %08x rdata %08x err %0d", cycle, apb_x.write ? "W" : "R", apb_x.addr,
                   apb_x.wdata, apb_vif.prdata, apb_vif.pslverr);
        if (!rst_n) $display("TRACE %0d reset", cycle);
      end
      if (rst_n && !prev_rst_n) reset_rise = cycle;
      // a read returns the registers as they were at the start of the cycle
      if (apb_x != null && !apb_x.write) model.apb_read(apb_x.addr, apb_x.model_rdata, apb_x.model_slverr);

      if (!rst_n) begin
        model.reset();
        lat_q.delete();
        outstanding     = 0;
        first_of_symbol = 1;
        wait_cnt        = 0;
        last_tree       = -1000;
      end else begin
        if (rx_x) begin
          tree = model.rx_is_tree(rx_vif.tuser);
          model.rx_beat(rx_vif.tdata, rx_vif.tuser, rx_vif.tlast, breg);
          rec           = new;
          rec.adm_cycle = cycle;
          rec.tree      = tree;
          lat_q.push_back(rec);
          if (tree) begin
            last_tree = cycle;
            tree_count++;
          end
          if (keep_adm) begin
            adm_cycles.push_back(cycle);
            adm_tree.push_back(tree);
          end
          rx_cur.accepted   = 1;
          rx_cur.xfer_cycle = cycle;
          rx_cur            = null;
          first_of_symbol   = rx_vif.tlast;
          rx_count++;
          if (meas_on) begin
            if (meas_count == 0) meas_first = cycle;
            meas_last = cycle;
            meas_count++;
          end
        end
        if (csi_x) begin
          model.csi_beat(csi_vif.tdata, csi_vif.tuser, csi_vif.tlast, breg);
          csi_cur.accepted   = 1;
          csi_cur.xfer_cycle = cycle;
          csi_cur            = null;
          csi_cycles.push_back(cycle);
          csi_count++;
        end
        if (apb_x != null) apb_complete(apb_x);
        if (llr_x) llr_beat();
      end

      // wait count of a rule-3 beat
      if (rst_ok && rx_vif.tvalid && wait_applies && !rx_x) wait_cnt++;
      else wait_cnt = 0;

      outstanding = outstanding + (rx_x && rst_n) - (llr_x && rst_n);
      prev_acc    = rx_x;
      prev_rst_n  = rst_n;
      if (!llr_vif.tready) last_llr_stall = cycle;
      if (keep_ready) ready_log[cycle] = llr_vif.tready;
      irq_log[cycle % 256] = sys_vif.irq;
      irq_step(rst_n, apb_x, en_start, breg);

      // watchdog
      if (csi_x || rx_x || llr_x || apb_x != null || !rst_n) last_progress = cycle;
      if (running && cycle - last_progress > watchdog) begin
        fail($sformatf("WATCHDOG no transfer for %0d cycles", watchdog));
        finish_now();
      end

      cycle++;
    endfunction

    // IRQ IN EVERY CYCLE
    // irq in cycle c shows the registers during cycle c - 1, which are the model state at the end of
    // the step of cycle c - 2. IRQ_ENABLE and the clearing of STATUS are exact in the model. A status
    // bit is set by the model at the transfer and by the block when the event reaches its stage, so
    // four things are checked:
    //   - irq is low after a cycle with IRQ_ENABLE zero
    //   - irq falls only two cycles after a write to STATUS or IRQ_ENABLE
    //   - irq in the cycle after a STATUS read is |(read value & IRQ_ENABLE)
    //   - after irq_quiet idle cycles (nothing presented or in flight, no bank writing) irq equals the model
    // A reset and the three cycles after it are not checked.
    function void irq_step(bit rst_n, hl_apb_item apb_x, bit [`HL_STATUS_W-1:0] enable_at_start,
                           bit [15:0] breg);
      bit irq;
      bit busy;
      irq = sys_vif.irq;
      if (!rst_n) last_rst_low = cycle;
      if (rst_n && cycle - last_rst_low > 3) begin
        irq_checks++;
        if (irq) irq_highs++;
        if (sys_vif.irq !== 1'b0 && sys_vif.irq !== 1'b1)
          fail($sformatf("IRQ cycle %0d: irq is %b", cycle, sys_vif.irq));
        else begin
          if (irq && irq_enable_zero[(cycle - 1) % 4])
            fail($sformatf("IRQ cycle %0d: irq high with IRQ_ENABLE zero in the cycle before", cycle));
          if (irq_prev && !irq) begin
            irq_falls++;
            if (irq_write_cycle != cycle - 2)
              fail($sformatf("IRQ cycle %0d: irq fell, last write to STATUS or IRQ_ENABLE in cycle %0d", cycle,
                             irq_write_cycle));
          end
          if (irq_read_cycle == cycle - 1 && irq != irq_read_expected)
            fail($sformatf("IRQ cycle %0d: irq %0d after a STATUS read whose enabled bits give %0d", cycle, irq,
                           irq_read_expected));
          if (cycle - 2 - last_busy >= irq_quiet) begin
            irq_idle_checks++;
            if (irq) irq_idle_highs++;
            if (irq != irq_predicted[(cycle - 2) % 4])
              fail($sformatf("IRQ cycle %0d, idle since %0d: irq %0d, model STATUS %03x IRQ_ENABLE %03x", cycle,
                             last_busy, irq, model.status, model.irq_enable));
          end
        end
      end
      if (rst_n && apb_x != null && apb_x.write && apb_x.addr inside {`HL_REG_STATUS, `HL_REG_IRQ_ENABLE})
        irq_write_cycle = cycle;
      if (rst_n && apb_x != null && !apb_x.write && apb_x.addr == `HL_REG_STATUS && !apb_x.slverr) begin
        irq_read_cycle = cycle;
        irq_read_expected = |(apb_x.rdata[`HL_STATUS_W-1:0] & enable_at_start);
      end
      irq_predicted[cycle % 4]   = model.irq();
      irq_enable_zero[cycle % 4] = enable_at_start == 0;
      busy = !rst_n || csi_vif.tvalid || rx_vif.tvalid || llr_vif.tvalid || outstanding != 0 ||
             bank_state_of(breg, 0) == `HL_BANK_WRITING || bank_state_of(breg, 1) == `HL_BANK_WRITING;
      if (busy) last_busy = cycle;
      irq_prev = irq;
    endfunction

    // APB COMPLETION
    function void apb_complete(hl_apb_item it);
      bit stable;
      it.rdata      = apb_vif.prdata;
      it.slverr     = apb_vif.pslverr;
      it.done_cycle = cycle;
      if (it.write) model.apb_write(it.addr, it.wdata, it.strb, it.model_slverr);
      if (it.slverr != it.model_slverr)
        fail($sformatf("APB %s 0x%03x data %08x strb %b: PSLVERR %0d, model %0d", it.write ? "write" : "read",
                       it.addr, it.wdata, it.strb, it.slverr, it.model_slverr));
      stable = it.addr inside {`HL_REG_ID, `HL_REG_CONFIG, `HL_REG_CTRL, `HL_REG_MODE, `HL_REG_MODULATION,
                               `HL_REG_LLR, `HL_REG_ACT_MODE, `HL_REG_ACT_MODUL, `HL_REG_ACT_LLR,
                               `HL_REG_IRQ_ENABLE, `HL_REG_SWAP_WAIT};
      if (!it.write && !it.slverr && (stable || it.compare_all) && it.rdata != it.model_rdata)
        fail($sformatf("APB read 0x%03x: %08x, model %08x", it.addr, it.rdata, it.model_rdata));
      it.done  = 1;
      apb_cur  = null;
    endfunction

    // M_LLR SCOREBOARD
    function void llr_beat();
      bit [`HL_LLR_DATA_W-1:0]  data;
      bit [`HL_LLR_TUSER_W-1:0] user;
      bit                       last;
      hl_latency_rec            rec;
      int                       lat;
      string                    lanes;
      byte                      seen;
      byte                      want;
      bit                       known;
      llr_count++;
      llr_cycles.push_back(cycle);
      if (keep_llr) begin
        llr_data_log.push_back(llr_vif.tdata);
        llr_user_log.push_back(llr_vif.tuser);
      end
      if (llr_vif.tuser[`HL_OUT_ERR_BIT]) llr_err_count++;
      known = model.pop_expected(data, user, last);
      if (keep_llr) model_data_log.push_back(data);
      if (!known)
        fail($sformatf("SCOREBOARD beat %0d on m_llr with nothing expected, tuser %04x", llr_count,
                       llr_vif.tuser));
      else if (llr_vif.tdata != data || llr_vif.tuser != user || llr_vif.tlast != last) begin
        lanes = "";
        for (int l = 0; l < `HL_LLR_LANES; l++)
          if (llr_vif.tdata[8*l+:8] != data[8*l+:8] && lanes.len() < 120) begin
            seen  = llr_vif.tdata[8*l+:8];
            want  = data[8*l+:8];
            lanes = {lanes, $sformatf(" %0d:%0d/%0d", l, seen, want)};
          end
        fail($sformatf("SCOREBOARD beat %0d tone %0d: tuser %04x tlast %0d, expected tuser %04x tlast %0d; lanes seen/expected%s",
                       llr_count, user[10:0], llr_vif.tuser, llr_vif.tlast, user, last, lanes));
      end
      if (lat_q.size() == 0) return;
      rec = lat_q.pop_front();
      lat = int'(cycle - rec.adm_cycle);
      if (lat > lat_max) lat_max = lat;
      if (lat < (rec.tree ? `HL_LAT_TREE : `HL_LAT_LIN))
        fail($sformatf("LATENCY vector admitted at %0d left after %0d cycles", rec.adm_cycle, lat));
      if (last_llr_stall < rec.adm_cycle) begin
        if (rec.tree) begin
          clean_tree_count++;
          if (lat < clean_tree_min) clean_tree_min = lat;
          if (lat > clean_tree_max) clean_tree_max = lat;
        end else begin
          clean_count++;
          if (lat < clean_min) clean_min = lat;
          if (lat > clean_max) clean_max = lat;
        end
        if (lat != (rec.tree ? `HL_LAT_TREE : `HL_LAT_LIN))
          fail($sformatf("LATENCY %s vector admitted at %0d with m_llr_tready high took %0d cycles",
                         rec.tree ? "tree" : "linear", rec.adm_cycle, lat));
      end
    endfunction

    // DRIVE THE NEXT CYCLE, CALLED JUST AFTER THE RISING EDGE
    function void drive();
      sys_vif.rst_n = reset_left == 0;
      if (reset_left > 0) reset_left--;

      if (csi_cur == null && csi_q.size() > 0) begin
        if (csi_wait < 0) csi_wait = csi_q[0].gap;
        if (csi_wait > 0) csi_wait--;
        else begin
          csi_cur  = csi_q.pop_front();
          csi_wait = -1;
        end
      end
      csi_vif.tvalid = csi_cur != null;
      csi_vif.tdata  = csi_cur != null ? csi_cur.data : {4{$urandom}};
      csi_vif.tuser  = csi_cur != null ? csi_cur.user : {$urandom, $urandom};
      csi_vif.tlast  = csi_cur != null ? csi_cur.last : $urandom;

      if (rx_cur == null && rx_q.size() > 0 &&
          (rx_q[0].hold_set < 0 || bank_with(rx_q[0].hold_set, `HL_BANK_READY) >= 0)) begin
        if (rx_wait < 0) rx_wait = rx_q[0].gap;
        if (rx_wait > 0) rx_wait--;
        else begin
          rx_cur  = rx_q.pop_front();
          rx_wait = -1;
        end
      end
      rx_vif.tvalid = rx_cur != null;
      rx_vif.tdata  = rx_cur != null ? rx_cur.data : {4{$urandom}};
      rx_vif.tuser  = rx_cur != null ? rx_cur.user : $urandom;
      rx_vif.tlast  = rx_cur != null ? rx_cur.last : $urandom;

      // A placed BANK read starts only on an idle bus. A reset drops it, so that an access held
      // through the reset completes in the first cycle that allows it.
      if (!sys_vif.rst_n) bank_read_phase = 0;
      else if (bank_read_phase == 1) bank_read_phase = 2;
      else if (bank_read_phase == 0 && apb_cur == null && apb_q.size() == 0 && bank_read_wanted())
        bank_read_phase = 1;
      if (apb_cur != null && apb_phase == 1) apb_phase = 2;
      else if (apb_cur == null && apb_q.size() > 0 && bank_read_phase == 0) begin
        apb_cur   = apb_q.pop_front();
        apb_phase = 1;
      end
      apb_vif.psel    = apb_cur != null;
      apb_vif.penable = apb_cur != null && apb_phase == 2;
      apb_vif.pwrite  = apb_cur != null ? apb_cur.write : 1'b0;
      apb_vif.paddr   = apb_cur != null ? apb_cur.addr : '0;
      apb_vif.pwdata  = apb_cur != null ? apb_cur.wdata : $urandom;
      apb_vif.pstrb   = (apb_cur != null && apb_cur.write) ? apb_cur.strb : 4'h0;
      apb_vif.pprot   = apb_cur != null ? apb_cur.prot : 3'($urandom);
      if (bank_read_phase != 0) begin
        apb_vif.psel    = 1'b1;
        apb_vif.penable = bank_read_phase == 2;
        apb_vif.paddr   = `HL_REG_BANK;
        apb_vif.pwdata  = '0;
        apb_vif.pprot   = '0;
      end

      if (burst_left > 0) burst_left--;
      else if (burst_per_mille > 0 && int'($urandom % 1000) < burst_per_mille)
        burst_left = urange(burst_min, burst_max);
      if (ready_at.exists(cycle)) begin
        llr_vif.tready = ready_at[cycle];
        ready_at.delete(cycle);
      end else if (ready_plan.size() > 0) llr_vif.tready = ready_plan.pop_front();
      else llr_vif.tready = !force_stall && burst_left == 0 && !chance(stall_pct);
    endfunction

    function bit irq_at(longint c);
      return irq_log[c % 256];
    endfunction

    // cycle of the s_csi beat with index n, counted from the start
    function longint first_csi_after(int n);
      return (csi_cycles.size() > n) ? csi_cycles[n] : -1;
    endfunction

    // TEST-SIDE TASKS
    task clocks(int n);
      repeat (n) @(posedge sys_vif.clk);
    endtask

    task apb(hl_apb_item it);
      apb_q.push_back(it);
      while (!it.done) @(posedge sys_vif.clk);
    endtask

    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, output bit slverr);
      hl_apb_item it;
      it       = new;
      it.write = 1;
      it.addr  = addr;
      it.wdata = data;
      it.strb  = strb;
      apb(it);
      slverr = it.slverr;
    endtask

    task write_ok(bit [11:0] addr, bit [31:0] data);
      bit e;
      write(addr, data, 4'hF, e);
      if (e) fail($sformatf("APB write 0x%03x data %08x refused", addr, data));
    endtask

    task read(bit [11:0] addr, output bit [31:0] data, input bit compare_all = 0);
      hl_apb_item it;
      it             = new;
      it.addr        = addr;
      it.compare_all = compare_all;
      apb(it);
      data = it.rdata;
    endtask

    task wait_bank(int id, int timeout = 40000);
      longint start;
      start = cycle;
      while (bank_with(id, `HL_BANK_READY) < 0 && bank_with(id, `HL_BANK_READING) < 0) begin
        if (cycle - start > timeout) begin
          fail($sformatf("TIMEOUT set %0d never became ready, BANK %04x", id, bank_reg()));
          finish_now();
        end
        @(posedge sys_vif.clk);
      end
    endtask

    task wait_accepted(hl_rx_item it, int timeout = 40000);
      longint start;
      start = cycle;
      while (!it.accepted) begin
        if (cycle - start > timeout) begin
          fail("TIMEOUT s_rx beat never accepted");
          finish_now();
        end
        @(posedge sys_vif.clk);
      end
    endtask

    task wait_rx_sent(int timeout = 200000);
      longint start;
      start = cycle;
      while (rx_q.size() > 0 || rx_cur != null || outstanding > 0) begin
        if (cycle - start > timeout) begin
          fail($sformatf("TIMEOUT receive traffic not drained, %0d queued, %0d outstanding", rx_q.size(),
                         outstanding));
          finish_now();
        end
        @(posedge sys_vif.clk);
      end
    endtask

    task wait_csi_sent(int timeout = 200000);
      longint start;
      start = cycle;
      while (csi_q.size() > 0 || csi_cur != null) begin
        if (cycle - start > timeout) begin
          fail($sformatf("TIMEOUT channel beats not accepted, %0d queued", csi_q.size()));
          finish_now();
        end
        @(posedge sys_vif.clk);
      end
    endtask

    // clocks until no beat has been admitted for quiet cycles
    task wait_rx_quiet(int quiet);
      longint count;
      longint since;
      count = -1;
      since = cycle;
      while (cycle - since < quiet) begin
        if (rx_count != count) begin
          count = rx_count;
          since = cycle;
        end
        @(posedge sys_vif.clk);
      end
    endtask

    // idle: nothing queued or in flight and no bank writing
    task wait_idle();
      longint start;
      force_stall     = 0;
      stall_pct       = 0;
      burst_per_mille = 0;
      wait_csi_sent();
      wait_rx_sent();
      start = cycle;
      while ((bank_state_of(bank_reg(), 0) == `HL_BANK_WRITING || bank_state_of(bank_reg(), 1) == `HL_BANK_WRITING)
             && cycle - start < 20000)
        @(posedge sys_vif.clk);
      clocks(300);
    endtask

    task pulse_reset(int n);
      reset_left = n;
      clocks(n + 1);
    endtask

    // REGISTER COMPARISON WHEN IDLE
    task check_regs();
      bit [11:0] addrs[$];
      bit [31:0] d;
      bit [31:0] status;
      bit [31:0] enable;
      addrs = '{`HL_REG_ID, `HL_REG_CONFIG, `HL_REG_CTRL, `HL_REG_MODE, `HL_REG_MODULATION, `HL_REG_LLR,
                `HL_REG_ACT_MODE, `HL_REG_ACT_MODUL, `HL_REG_ACT_LLR, `HL_REG_STATUS, `HL_REG_IRQ_ENABLE,
                `HL_REG_BANK, `HL_REG_SWAP_WAIT, `HL_REG_CNT_SAT_IN, `HL_REG_CNT_SAT_ROT, `HL_REG_CNT_SAT_LLR,
                `HL_REG_CNT_CLAMP, `HL_REG_CNT_RANK, `HL_REG_CNT_ERR_VEC};
      foreach (addrs[i]) begin
        read(addrs[i], d, 1);
        if (addrs[i] == `HL_REG_STATUS) status = d;
        if (addrs[i] == `HL_REG_IRQ_ENABLE) enable = d;
      end
      clocks(2);
      if (sys_vif.irq !== |(status & enable))
        fail($sformatf("IRQ %0d with STATUS %08x IRQ_ENABLE %08x", sys_vif.irq, status, enable));
    endtask

    // FIGURES
    // Figures of a reduced build carry its sizes in the name.
    function void figure(string name, string value, string target);
      if (max_streams != 4 || max_rx != 4 || k_max != 16)
        name = $sformatf("%s_s%0dr%0dk%0d", name, max_streams, max_rx, k_max);
      $display("FIGURE %s %s target %s", name, value, target);
    endfunction

    // END OF TEST
    task finish_test(bit idle_checks = 1);
      if (idle_checks) begin
        wait_idle();
        check_regs();
        if (model.expected_count() != 0)
          fail($sformatf("SCOREBOARD %0d expected beats never left on m_llr", model.expected_count()));
      end
      if (model.inconsistencies != 0)
        fail($sformatf("MODEL %0d transfers no legal bank state explains", model.inconsistencies));
      $display("INFO cycles %0d csi beats %0d rx beats %0d (%0d tree) llr beats %0d (%0d error) admission checks %0d",
               cycle, csi_count, rx_count, tree_count, llr_count, llr_err_count, admit_checks);
      $display("INFO bank states checked in %0d cycles, entered: writing %0d, ready %0d, reading %0d, draining %0d, free %0d",
               bank_cycles, bank_changes[`HL_BANK_WRITING], bank_changes[`HL_BANK_READY],
               bank_changes[`HL_BANK_READING], bank_changes[`HL_BANK_DRAINING], bank_changes[`HL_BANK_FREE]);
      $display("INFO bank timing: ready %0d times after a tlast with a record and %0d without, free %0d times after the last vector",
               bank_timed[0], bank_timed[1], bank_timed[2]);
      $display("INFO BANK reads %0d (%0d placed), %0d in the first cycle of a change and %0d in the cycle before; s_csi first beats taken as a bank turned free %0d",
               bank_reads_checked, bank_reads_placed, bank_reads_at, bank_reads_before, csi_free_checks);
      $display("INFO irq checked in %0d cycles, high in %0d, %0d falls; compared with the model STATUS in %0d idle cycles, high in %0d",
               irq_checks, irq_highs, irq_falls, irq_idle_checks, irq_idle_highs);
      finish_now();
    endtask

    function void finish_now();
      running = 0;
      if (fail_count == 0) $display("RESULT: PASS");
      else $display("RESULT: FAIL %s", first_fail);
      $finish;
    endfunction

  endclass

endpackage
